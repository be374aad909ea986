syn/pnr/ppu_dprs_prog_pnr.sv
