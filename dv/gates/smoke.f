../top/tb_dpi_pkg.sv
../top/tb_rx.sv
../top/tb_pbuf.sv
../top/tb_mau.sv
../top/tb_tx.sv
../top/tb_axi.sv
../top/tb_top.sv
