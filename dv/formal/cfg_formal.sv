// Formal harness for the AXI4-Lite side of the register port.
module cfg_formal
  import ppu_pkg::*;
#(
    parameter int WAIT_LIMIT = SLOT_GAP,  // a commit waits for its slot, one per SLOT_GAP cycles
    parameter int PARITY_W = $clog2(3 * STAGES + 1)  // table parity count of ppu_evt_if
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // AXI master
    input  logic                                    awvalid,
    input  logic       [AXI_ADDR_W-1:0]             awaddr,
    input  logic       [           2:0]             awprot,
    input  logic                                    wvalid,
    input  logic       [AXI_DATA_W-1:0]             wdata,
    input  logic       [           3:0]             wstrb,
    input  logic                                    bready,
    input  logic                                    arvalid,
    input  logic       [AXI_ADDR_W-1:0]             araddr,
    input  logic       [           2:0]             arprot,
    input  logic                                    rready,
    // other ports, free
    input  logic                                    slot_issue,
    input  logic                                    rdbk_valid,
    input  slot_t                                   rdbk_slot,
    input  logic       [          31:0]             dcfg_rdata,
    input  logic                                    dcfg_active,
    input  logic                                    dcfg_pending,
    input  logic       [           1:0]             dcfg_loaded,
    input  logic                                    dcfg_switch_done,
    input  logic       [           2:0]             evt_pkts_in,
    input  logic       [           2:0]             evt_bus_idle_data,
    input  logic       [           2:0]             evt_bus_sop_open,
    input  logic       [           2:0]             evt_bus_eop_idle,
    input  logic       [           2:0]             evt_hq_overflow,
    input  logic       [  PARITY_W-1:0]             evt_tbl_parity,
    input  logic       [   STAGE_W-1:0]             evt_par_stage,
    input  par_table_e                              evt_par_table,
    input  logic       [     IDX_W-1:0]             evt_par_index,
    input  logic                                    evt_par_bank,
    input  logic       [           1:0]             evt_phvs_out,
    input  logic       [ERR_CLASSES-1:0][1:0]       evt_err_class,
    input  logic       [           2:0]             evt_pkts_out,
    input  logic       [           1:0]             evt_dp_err,
    input  logic       [           1:0]             evt_mau_mismatch,
    input  logic       [           1:0]             evt_drops,
    input  logic       [           2:0]             evt_ptp_missed,
    input  logic       [           2:0]             evt_int_missed,
    // AXI slave outputs, for the path check
    output logic                                    awready,
    output logic                                    wready,
    output logic                                    bvalid,
    output logic       [           1:0]             bresp,
    output logic                                    arready,
    output logic                                    rvalid,
    output logic       [AXI_DATA_W-1:0]             rdata,
    output logic       [           1:0]             rresp
);

  localparam int OUT_W = 3;
  localparam int WAIT_W = $clog2(WAIT_LIMIT + 2);
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // DESIGN
  ppu_axil_if axi ();
  ppu_slot_if slot ();
  ppu_rdbk_if rdbk ();
  ppu_dcfg_if dcfg ();
  ppu_evt_if evt ();
  logic irq;

  always_comb begin
    axi.awvalid = awvalid;
    axi.awaddr = awaddr;
    axi.awprot = awprot;
    axi.wvalid = wvalid;
    axi.wdata = wdata;
    axi.wstrb = wstrb;
    axi.bready = bready;
    axi.arvalid = arvalid;
    axi.araddr = araddr;
    axi.arprot = arprot;
    axi.rready = rready;
    awready = axi.awready;
    wready = axi.wready;
    bvalid = axi.bvalid;
    bresp = axi.bresp;
    arready = axi.arready;
    rvalid = axi.rvalid;
    rdata = axi.rdata;
    rresp = axi.rresp;

    slot.issue = slot_issue;
    rdbk.valid = rdbk_valid;
    rdbk.slot = rdbk_slot;
    dcfg.rdata = dcfg_rdata;
    dcfg.active = dcfg_active;
    dcfg.pending = dcfg_pending;
    dcfg.loaded = dcfg_loaded;
    dcfg.switch_done = dcfg_switch_done;

    evt.pkts_in = evt_pkts_in;
    evt.bus_idle_data = evt_bus_idle_data;
    evt.bus_sop_open = evt_bus_sop_open;
    evt.bus_eop_idle = evt_bus_eop_idle;
    evt.hq_overflow = evt_hq_overflow;
    evt.tbl_parity = evt_tbl_parity;
    evt.par_stage = evt_par_stage;
    evt.par_table = evt_par_table;
    evt.par_index = evt_par_index;
    evt.par_bank = evt_par_bank;
    evt.phvs_out = evt_phvs_out;
    evt.err_class = evt_err_class;
    evt.pkts_out = evt_pkts_out;
    evt.dp_err = evt_dp_err;
    evt.mau_mismatch = evt_mau_mismatch;
    evt.drops = evt_drops;
    evt.ptp_missed = evt_ptp_missed;
    evt.int_missed = evt_int_missed;
  end

  ppu_cfg u_cfg (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi.slave),
      .slot (slot.cfg),
      .rdbk (rdbk.dst),
      .dcfg (dcfg.cfg),
      .evt  (evt.cfg),
      .irq  (irq)
  );

`ifndef CFG_PATHS
  // HISTORY
  logic                  started_q = 1'b0;  // a reset has been seen
  logic                  past_rst_n_q;
  logic                  past_awvalid_q;
  logic                  past_awready_q;
  logic [AXI_ADDR_W-1:0] past_awaddr_q;
  logic [           2:0] past_awprot_q;
  logic                  past_wvalid_q;
  logic                  past_wready_q;
  logic [AXI_DATA_W-1:0] past_wdata_q;
  logic [           3:0] past_wstrb_q;
  logic                  past_arvalid_q;
  logic                  past_arready_q;
  logic [AXI_ADDR_W-1:0] past_araddr_q;
  logic [           2:0] past_arprot_q;
  logic                  past_bvalid_q;
  logic                  past_bready_q;
  logic [           1:0] past_bresp_q;
  logic                  past_rvalid_q;
  logic                  past_rready_q;
  logic [AXI_DATA_W-1:0] past_rdata_q;
  logic [           1:0] past_rresp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) started_q <= 1'b1;
    past_rst_n_q   <= rst_n;
    past_awvalid_q <= awvalid;
    past_awready_q <= awready;
    past_awaddr_q  <= awaddr;
    past_awprot_q  <= awprot;
    past_wvalid_q  <= wvalid;
    past_wready_q  <= wready;
    past_wdata_q   <= wdata;
    past_wstrb_q   <= wstrb;
    past_arvalid_q <= arvalid;
    past_arready_q <= arready;
    past_araddr_q  <= araddr;
    past_arprot_q  <= arprot;
    past_bvalid_q  <= bvalid;
    past_bready_q  <= bready;
    past_bresp_q   <= bresp;
    past_rvalid_q  <= rvalid;
    past_rready_q  <= rready;
    past_rdata_q   <= rdata;
    past_rresp_q   <= rresp;
  end

  // OUTSTANDING TRANSFERS
  logic             aw_fire;
  logic             w_fire;
  logic             b_fire;
  logic             ar_fire;
  logic             r_fire;
  logic [OUT_W-1:0] aw_open_q;  // addresses accepted, response not taken
  logic [OUT_W-1:0] w_open_q;  // data accepted, response not taken
  logic [OUT_W-1:0] ar_open_q;

  always_comb begin
    aw_fire = awvalid && awready;
    w_fire  = wvalid && wready;
    b_fire  = bvalid && bready;
    ar_fire = arvalid && arready;
    r_fire  = rvalid && rready;
  end

  // The counters saturate so that an excess shows as a failed check, not
  // as a wrap back into range.
  function automatic logic [OUT_W-1:0] step(logic [OUT_W-1:0] open, logic up, logic down);
    logic [OUT_W-1:0] next;
    next = open + OUT_W'(up) - OUT_W'(down && open != '0);
    if (open == '1) next = '1;
    return next;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= step(aw_open_q, aw_fire, b_fire);
      w_open_q  <= step(w_open_q, w_fire, b_fire);
      ar_open_q <= step(ar_open_q, ar_fire, r_fire);
    end
  end

  // INPUT RULES
  logic held_before;  // this cycle and the last are out of reset

  assign held_before = started_q && past_rst_n_q && rst_n;

  always_comb begin
    // The master drives every VALID low during reset (AMBA AXI and ACE
    // Protocol Specification, A3.1.2 Reset)
    if (!rst_n) begin
      assume (!awvalid);
      assume (!wvalid);
      assume (!arvalid);
    end
    // A VALID with its information stays unchanged until the handshake (AMBA
    // AXI and ACE Protocol Specification, A3.2.1 Handshake process)
    if (held_before && past_awvalid_q && !past_awready_q) begin
      assume (awvalid);
      assume (awaddr == past_awaddr_q);
      assume (awprot == past_awprot_q);
    end
    if (held_before && past_wvalid_q && !past_wready_q) begin
      assume (wvalid);
      assume (wdata == past_wdata_q);
      assume (wstrb == past_wstrb_q);
    end
    if (held_before && past_arvalid_q && !past_arready_q) begin
      assume (arvalid);
      assume (araddr == past_araddr_q);
      assume (arprot == past_arprot_q);
    end
  end

  // PROPERTIES
  logic check;

  assign check = started_q && rst_n;

`ifdef CFG_PROGRESS
  // Cycles that an outstanding request has waited for its response, and a
  // request without one outstanding has waited to be taken. The response
  // waits are counted whatever BREADY and RREADY do, because the slave must
  // not wait for READY before asserting VALID. Cycles in which a slot
  // request waits for the dispatcher are left out of the write wait, so the
  // bound holds however long the dispatcher takes.
  logic slot_wait;

  assign slot_wait = slot.req && !slot_issue;

  logic [WAIT_W-1:0] b_wait_q;
  logic [WAIT_W-1:0] r_wait_q;
  logic [WAIT_W-1:0] aw_wait_q;
  logic [WAIT_W-1:0] w_wait_q;
  logic [WAIT_W-1:0] ar_wait_q;

  function automatic logic [WAIT_W-1:0] count(logic [WAIT_W-1:0] wait_now, logic waiting);
    if (!waiting) return '0;
    if (wait_now == '1) return wait_now;
    return wait_now + WAIT_W'(1);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_wait_q  <= '0;
      r_wait_q  <= '0;
      aw_wait_q <= '0;
      w_wait_q  <= '0;
      ar_wait_q <= '0;
    end else begin
      b_wait_q  <= count(b_wait_q, aw_open_q != '0 && w_open_q != '0 && !bvalid && !slot_wait);
      r_wait_q  <= count(r_wait_q, ar_open_q != '0 && !rvalid);
      aw_wait_q <= count(aw_wait_q, awvalid && !awready && aw_open_q == '0);
      w_wait_q  <= count(w_wait_q, wvalid && !wready && w_open_q == '0);
      ar_wait_q <= count(ar_wait_q, arvalid && !arready && ar_open_q == '0);
    end
  end

  always_comb begin
    if (check) begin
      a_b_in_time : assert (b_wait_q <= WAIT_W'(WAIT_LIMIT));
      a_r_in_time : assert (r_wait_q <= WAIT_W'(WAIT_LIMIT));
      a_aw_taken_in_time : assert (aw_wait_q <= WAIT_W'(WAIT_LIMIT));
      a_w_taken_in_time : assert (w_wait_q <= WAIT_W'(WAIT_LIMIT));
      a_ar_taken_in_time : assert (ar_wait_q <= WAIT_W'(WAIT_LIMIT));
    end
  end
`elsif CFG_COVER
  // Reads of INT_MISSED, for the cover that it counts and reads back
  localparam logic [AXI_ADDR_W-1:0] INT_MISSED_ADDR = 16'h0444;

  logic int_missed_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) int_missed_read_q <= 1'b0;
    else if (ar_fire) int_missed_read_q <= araddr[AXI_ADDR_W-1:2] == INT_MISSED_ADDR[AXI_ADDR_W-1:2];
  end

  always_comb begin
    if (check) begin
      c_write_answered : cover (b_fire && past_bvalid_q && !past_bready_q);
      c_read_answered : cover (r_fire && past_rvalid_q && !past_rready_q);
      c_read_and_write : cover (b_fire && r_fire);
      c_slverr : cover (b_fire && bresp == RESP_SLVERR);
      c_switch : cover (dcfg.switch_req);
      c_force : cover (dcfg.force_req);
      c_ptp_delay : cover (dcfg.ptp_delay[63:32] != '0 && dcfg.ptp_delay[31:0] != '0);
      c_ptp_byte_time : cover (dcfg.ptp_byte_time != PTP_BT_RESET);
      c_ts_egress_delay : cover (dcfg.ts_egress_delay[31] && dcfg.ts_egress_delay[7:0] != '0);
      c_int_missed_read : cover (r_fire && int_missed_read_q && rresp == RESP_OKAY && rdata > 32'd7);
    end
  end
`else
  always_comb begin
    // Every AXI ready and valid is low while rst_n is low (interface
    // specification, Reset)
    if (started_q && !rst_n) begin
      a_reset_quiet : assert (!awready && !wready && !arready && !bvalid && !rvalid);
    end

    if (check) begin
      // No response without an accepted request. BVALID waits for both the
      // AW and W handshakes, RVALID for the AR handshake (AXI specification,
      // A3.3.1 Dependencies between channel handshake signals).
      a_b_after_request : assert (!bvalid || (aw_open_q != '0 && w_open_q != '0));
      a_r_after_request : assert (!rvalid || ar_open_q != '0);

      // One write and one read in progress. A write or read is accepted only
      // after the previous response has been taken.
      a_aw_one : assert (!aw_fire || aw_open_q == '0);
      a_w_one : assert (!w_fire || w_open_q == '0);
      a_ar_one : assert (!ar_fire || ar_open_q == '0);
      a_open_bound : assert (aw_open_q <= 1 && w_open_q <= 1 && ar_open_q <= 1);

      // Response codes
      a_bresp_code : assert (!bvalid || bresp == RESP_OKAY || bresp == RESP_SLVERR);
      a_rresp_code : assert (!rvalid || rresp == RESP_OKAY || rresp == RESP_SLVERR);

      // A request in the first cycle after reset is accepted (interface
      // specification, Reset)
      if (!past_rst_n_q) begin
        a_ar_after_reset : assert (!arvalid || arready);
        a_w_after_reset : assert (!(awvalid && wvalid) || (awready && wready));
      end
    end

    // A response stays valid with its information until taken (AXI
    // specification, A3.2.1 Handshake process)
    if (check && held_before && past_bvalid_q && !past_bready_q) begin
      a_b_held : assert (bvalid && bresp == past_bresp_q);
    end
    if (check && held_before && past_rvalid_q && !past_rready_q) begin
      a_r_held : assert (rvalid && rdata == past_rdata_q && rresp == past_rresp_q);
    end
  end
`endif
`endif

endmodule
