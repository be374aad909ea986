// Event counts from every unit into the counters and status of ppu_cfg.
interface ppu_evt_if;
  import ppu_pkg::*;

  localparam int TABLE_PARITY_W = $clog2(3 * STAGES + 1);  // at most three detections a stage

  // receiver
  logic       [               2:0]      pkts_in;
  logic       [               2:0]      bus_idle_data;
  logic       [               2:0]      bus_sop_open;
  logic       [               2:0]      bus_eop_idle;

  // header queue
  logic       [               2:0]      hq_overflow;

  // lanes
  logic       [TABLE_PARITY_W-1:0]      tbl_parity;  // detections this cycle
  logic       [       STAGE_W-1:0]      par_stage;  // lowest stage among them
  par_table_e                           par_table;
  logic       [         IDX_W-1:0]      par_index;
  logic                                 par_bank;

  // PHV assembly
  logic       [               1:0]      phvs_out;
  logic       [   ERR_CLASSES-1:0][1:0] err_class;

  // deparser
  logic       [               2:0]      pkts_out;
  logic       [               1:0]      dp_err;
  logic       [               1:0]      mau_mismatch;
  logic       [               1:0]      drops;
  logic       [               2:0]      ptp_missed;  // SOPs taken a beat, up to four
  logic       [               2:0]      int_missed;

  modport seg(output pkts_in, bus_idle_data, bus_sop_open, bus_eop_idle);
  modport hq(output hq_overflow);
  modport lane(output tbl_parity, par_stage, par_table, par_index, par_bank);
  modport phv(output phvs_out, err_class);
  modport dprs(output pkts_out, dp_err, mau_mismatch, drops, ptp_missed, int_missed);
  modport cfg(
      input pkts_in, bus_idle_data, bus_sop_open, bus_eop_idle, hq_overflow,
      input tbl_parity, par_stage, par_table, par_index, par_bank, phvs_out, err_class,
      input pkts_out, dp_err, mau_mismatch, drops, ptp_missed, int_missed
  );
endinterface
