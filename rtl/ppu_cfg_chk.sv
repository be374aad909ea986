// Protocol checks on the register port and its maintenance slots.
module ppu_cfg_chk
  import ppu_pkg::*;
#(
    parameter int BUILT_STAGES = ppu_pkg::STAGES,
    parameter int OPEN_W = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   awvalid,
    input logic                   awready,
    input logic  [AXI_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic  [AXI_DATA_W-1:0] wdata,
    input logic  [           3:0] wstrb,
    input logic                   bvalid,
    input logic                   bready,
    input logic  [           1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic  [AXI_ADDR_W-1:0] araddr,
    input logic                   rvalid,
    input logic                   rready,
    input logic  [AXI_DATA_W-1:0] rdata,
    input logic  [           1:0] rresp,
    input logic                   slot_req,
    input logic                   slot_issue,
    input slot_t                  slot_data,
    input logic                   rdbk_start,        // readback command accepted
    input logic                   rdbk_valid,
    input logic  [    OPEN_W-1:0] rdbk_open,
    input logic                   dp_we,
    input logic                   dp_wbank,
    input logic  [ DP_ADDR_W-1:0] dp_waddr,
    input logic                   dp_re,
    input logic  [ DP_ADDR_W-1:0] dp_raddr,
    input logic                   dp_switch_req,
    input logic                   dp_force_req,
    input logic                   dp_active,
    input logic                   dp_pending,
    input logic  [      TS_W-1:0] ptp_delay,
    input logic  [  PTP_BT_W-1:0] ptp_byte_time,
    input logic  [TS_DELAY_W-1:0] ts_egress_delay,
    input logic  [           2:0] int_missed,        // INT_MISSED events this cycle
    input logic  [          31:0] int_missed_count,
    input logic                   irq_level,         // |(IRQ_STATUS & IRQ_ENABLE)
    input logic                   irq
);

  localparam logic [AXI_ADDR_W-1:0] CMD_ADDR = 16'h0020;
  localparam logic [AXI_ADDR_W-1:0] PTP_DELAY_LO_ADDR = 16'h0030;
  localparam logic [AXI_ADDR_W-1:0] PTP_DELAY_HI_ADDR = 16'h0034;
  localparam logic [AXI_ADDR_W-1:0] PTP_BYTE_TIME_ADDR = 16'h0038;
  localparam logic [AXI_ADDR_W-1:0] TS_EGRESS_DELAY_ADDR = 16'h003C;
  localparam logic [AXI_ADDR_W-1:0] CNT_CLEAR_ADDR = 16'h0018;
  localparam logic [AXI_ADDR_W-1:0] COUNT_ADDR = 16'h0400;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // OUTSTANDING TRANSFERS
  logic       aw_open_q;
  logic       w_open_q;
  logic       ar_open_q;
  logic       cmd_open_q;
  logic       cmd_issued_q;
  logic [7:0] since_issue_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q     <= 1'b0;
      w_open_q      <= 1'b0;
      ar_open_q     <= 1'b0;
      cmd_open_q    <= 1'b0;
      cmd_issued_q  <= 1'b0;
      since_issue_q <= 8'hFF;
    end else begin
      if (awvalid && awready) begin
        aw_open_q  <= 1'b1;
        cmd_open_q <= (awaddr[AXI_ADDR_W-1:2] == CMD_ADDR[AXI_ADDR_W-1:2]);
      end else if (bvalid && bready) begin
        aw_open_q  <= 1'b0;
        cmd_open_q <= 1'b0;
      end
      if (wvalid && wready) begin
        w_open_q <= 1'b1;
      end else if (bvalid && bready) begin
        w_open_q <= 1'b0;
      end
      if (arvalid && arready) begin
        ar_open_q <= 1'b1;
      end else if (rvalid && rready) begin
        ar_open_q <= 1'b0;
      end
      if (slot_issue && slot_req) begin
        cmd_issued_q <= 1'b1;
      end else if (bvalid && bready) begin
        cmd_issued_q <= 1'b0;
      end
      if (slot_issue && slot_req) begin
        since_issue_q <= 8'd1;
      end else if (since_issue_q != 8'hFF) begin
        since_issue_q <= since_issue_q + 8'd1;
      end
    end
  end

  // WAITS
  // A write response is owed at most SLOT_GAP cycles, leaving out cycles in
  // which a slot request waits for the dispatcher. A request is taken at
  // most SLOT_GAP cycles after the previous response of its kind.
  localparam int WAIT_W = $clog2(SLOT_GAP + 2);

  logic [WAIT_W-1:0] b_wait_q;
  logic [WAIT_W-1:0] r_wait_q;
  logic [WAIT_W-1:0] aw_wait_q;
  logic [WAIT_W-1:0] w_wait_q;
  logic [WAIT_W-1:0] ar_wait_q;

  function automatic logic [WAIT_W-1:0] wait_step(logic [WAIT_W-1:0] count, logic waiting);
    if (!waiting) return '0;
    if (count == '1) return count;
    return count + WAIT_W'(1);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_wait_q  <= '0;
      r_wait_q  <= '0;
      aw_wait_q <= '0;
      w_wait_q  <= '0;
      ar_wait_q <= '0;
    end else begin
      b_wait_q <= wait_step(
          b_wait_q, aw_open_q && w_open_q && !bvalid && !(slot_req && !slot_issue)
      );
      r_wait_q <= wait_step(r_wait_q, ar_open_q && !rvalid);
      aw_wait_q <= wait_step(aw_wait_q, awvalid && !awready && !aw_open_q);
      w_wait_q <= wait_step(w_wait_q, wvalid && !wready && !w_open_q);
      ar_wait_q <= wait_step(ar_wait_q, arvalid && !arready && !ar_open_q);
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
    !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid && !slot_req && !irq);

  // AXI HANDSHAKES, MASTER SIDE
  // A master may drop a waiting request in reset. The sampled rst_n is tested
  // again because disable iff sees the new value at the last edge of a
  // one-cycle reset, where a request from before the reset is still sampled.
  a_aw_hold :
  assert property (rst_n && awvalid && !awready |=> awvalid && $stable(awaddr));
  a_w_hold :
  assert property (rst_n && wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb));
  a_ar_hold :
  assert property (rst_n && arvalid && !arready |=> arvalid && $stable(araddr));

  // AXI HANDSHAKES, SLAVE SIDE
  a_b_hold :
  assert property (bvalid && !bready |=> bvalid && $stable(bresp));
  a_r_hold :
  assert property (rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp));
  a_b_resp :
  assert property (bvalid |-> bresp == 2'd0 || bresp == 2'd2);
  a_r_resp :
  assert property (rvalid |-> rresp == 2'd0 || rresp == 2'd2);

  // No response without its request
  a_b_after_req :
  assert property (bvalid |-> aw_open_q && w_open_q);
  a_r_after_req :
  assert property (rvalid |-> ar_open_q);
  a_one_write :
  assert property (aw_open_q |-> !awready);
  a_one_read :
  assert property (ar_open_q |-> !arready);
  a_one_write_data :
  assert property (w_open_q |-> !(wvalid && wready));

  // A request in the first cycle after reset is taken
  a_ar_after_reset :
  assert property (!$past(rst_n) && arvalid |-> arready);
  a_w_after_reset :
  assert property (!$past(rst_n) && awvalid && wvalid |-> awready && wready);

  // No deadlock
  a_b_in_time :
  assert property (b_wait_q <= WAIT_W'(SLOT_GAP));
  a_r_in_time :
  assert property (r_wait_q <= WAIT_W'(SLOT_GAP));
  a_aw_in_time :
  assert property (aw_wait_q <= WAIT_W'(SLOT_GAP));
  a_w_in_time :
  assert property (w_wait_q <= WAIT_W'(SLOT_GAP));
  a_ar_in_time :
  assert property (ar_wait_q <= WAIT_W'(SLOT_GAP));

  // SLOTS
  a_issue_with_req :
  assert property (slot_issue |-> slot_req);
  a_req_held :
  assert property (slot_req && !slot_issue |=> slot_req && $stable(slot_data));
  a_slot_op :
  assert property (slot_req |-> slot_data.op == SLOT_COMMIT || slot_data.op == SLOT_READBACK);
  a_slot_gap :
  assert property (slot_req && slot_issue |-> since_issue_q >= 8'(SLOT_GAP));
  a_slot_for_cmd :
  assert property (slot_req |-> cmd_open_q && !cmd_issued_q);
  a_slot_stage_built :
  assert property (slot_req && slot_data.tbl != TBL_START |-> 32'(slot_data.stage) < BUILT_STAGES);

  // A good CMD answers in the cycle after its slot issues, and never before.
  a_cmd_resp_issue :
  assert property (slot_req && slot_issue |=> bvalid && bresp == 2'd0);
  a_cmd_okay_late :
  assert property (bvalid && cmd_open_q && bresp == 2'd0 |-> cmd_issued_q);

  // READBACKS
  a_rdbk_expected :
  assert property (rdbk_valid |-> rdbk_open != '0);
  a_rdbk_room :
  assert property (rdbk_start |-> rdbk_open != '1);

  // DEPARSE PROGRAM PORT
  a_dp_write_inactive :
  assert property (dp_we |-> !dp_pending && dp_wbank != dp_active);
  a_dp_write_word :
  assert property (dp_we |-> 32'(dp_waddr) < DP_BANK_WORDS);
  a_dp_read_word :
  assert property (dp_re |-> 32'(dp_raddr) < DP_BANK_WORDS);
  // BANK SWITCH
  a_dp_switch_idle :
  assert property (dp_switch_req |-> !dp_pending);
  a_dp_force_pending :
  assert property (dp_force_req |-> dp_pending);
  a_dp_switch_or_force :
  assert property (!(dp_switch_req && dp_force_req));
  a_dp_requests_short :
  assert property (dp_switch_req || dp_force_req |=> !dp_switch_req && !dp_force_req);
  a_commit_active_bank :
  assert property (slot_req && slot_data.op == SLOT_COMMIT && dp_pending |-> slot_data.bank == dp_active);

  // PTP AND INT SETTINGS
  // A write is taken in the cycle after both its address and its data are
  // in. The settings below follow the register rules from the AXI side alone.
  logic [AXI_ADDR_W-3:0] wr_word_q;
  logic [          31:0] wr_data_q;
  logic [           3:0] wr_strb_q;
  logic                  wr_taken_q;
  logic                  wr_now;
  logic [          31:0] wr_keep;
  logic [          31:0] wr_bits;

  assign wr_now  = aw_open_q && w_open_q && !wr_taken_q;
  assign wr_keep = ~{{8{wr_strb_q[3]}}, {8{wr_strb_q[2]}}, {8{wr_strb_q[1]}}, {8{wr_strb_q[0]}}};
  assign wr_bits = wr_data_q & ~wr_keep;

  always_ff @(posedge clk) begin
    if (awvalid && awready) wr_word_q <= awaddr[AXI_ADDR_W-1:2];
    if (wvalid && wready) begin
      wr_data_q <= wdata;
      wr_strb_q <= wstrb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_taken_q <= 1'b0;
    end else if (wr_now) begin
      wr_taken_q <= 1'b1;
    end else if (bvalid && bready) begin
      wr_taken_q <= 1'b0;
    end
  end

  function automatic logic is_setting(logic [AXI_ADDR_W-3:0] word);
    return word == PTP_DELAY_LO_ADDR[AXI_ADDR_W-1:2] || word == PTP_DELAY_HI_ADDR[AXI_ADDR_W-1:2]
        || word == PTP_BYTE_TIME_ADDR[AXI_ADDR_W-1:2]
        || word == TS_EGRESS_DELAY_ADDR[AXI_ADDR_W-1:2];
  endfunction

  // expected settings
  logic [          31:0] staged_m;
  logic [      TS_W-1:0] delay_m;
  logic [  PTP_BT_W-1:0] byte_time_m;
  logic [TS_DELAY_W-1:0] ts_delay_m;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_m    <= '0;
      delay_m     <= '0;
      byte_time_m <= PTP_BT_RESET;
      ts_delay_m  <= '0;
    end else if (wr_now) begin
      if (wr_word_q == PTP_DELAY_LO_ADDR[AXI_ADDR_W-1:2])
        staged_m <= (staged_m & wr_keep) | wr_bits;
      if (wr_word_q == PTP_DELAY_HI_ADDR[AXI_ADDR_W-1:2])
        delay_m <= {(delay_m[63:32] & wr_keep) | wr_bits, staged_m};
      if (wr_word_q == PTP_BYTE_TIME_ADDR[AXI_ADDR_W-1:2])
        byte_time_m <= (byte_time_m & wr_keep) | wr_bits;
      if (wr_word_q == TS_EGRESS_DELAY_ADDR[AXI_ADDR_W-1:2])
        ts_delay_m <= (ts_delay_m & wr_keep) | wr_bits;
    end
  end

  logic rst_n_q;
  logic delay_written_q;
  logic byte_time_written_q;
  logic ts_delay_written_q;

  always_ff @(posedge clk) begin
    rst_n_q             <= rst_n;
    delay_written_q     <= wr_now && wr_word_q == PTP_DELAY_HI_ADDR[AXI_ADDR_W-1:2];
    byte_time_written_q <= wr_now && wr_word_q == PTP_BYTE_TIME_ADDR[AXI_ADDR_W-1:2];
    ts_delay_written_q  <= wr_now && wr_word_q == TS_EGRESS_DELAY_ADDR[AXI_ADDR_W-1:2];
  end

  a_ptp_reset :
  assert property (!rst_n_q |-> ptp_delay == '0 && ptp_byte_time == PTP_BT_RESET);
  a_ptp_delay :
  assert property (ptp_delay == delay_m);
  a_ptp_byte_time :
  assert property (ptp_byte_time == byte_time_m);

  // Both halves of the delay move together, and only for a write of the high word.
  a_ptp_delay_step :
  assert property (rst_n_q && !delay_written_q |-> $stable(ptp_delay));
  a_ptp_byte_time_step :
  assert property (rst_n_q && !byte_time_written_q |-> $stable(ptp_byte_time));

  a_ts_delay_reset :
  assert property (!rst_n_q |-> ts_egress_delay == '0);
  a_ts_delay :
  assert property (ts_egress_delay == ts_delay_m);
  a_ts_delay_step :
  assert property (rst_n_q && !ts_delay_written_q |-> $stable(ts_egress_delay));

  a_setting_write_okay :
  assert property (bvalid && is_setting(wr_word_q) |-> bresp == 2'd0);

  // A read returns the settings in use in the cycle after its address, so a
  // write taken together with the read is not yet seen.
  logic [AXI_ADDR_W-3:0] rd_word_q;
  logic                  rd_look_q;
  logic                  rd_setting_q;
  logic [          31:0] rd_value_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_look_q <= 1'b0;
      rd_setting_q <= 1'b0;
    end else begin
      rd_look_q <= arvalid && arready;
      if (arvalid && arready) rd_setting_q <= 1'b0;
      else if (rd_look_q) rd_setting_q <= is_setting(rd_word_q);
    end
  end

  always_ff @(posedge clk) begin
    if (arvalid && arready) rd_word_q <= araddr[AXI_ADDR_W-1:2];
    if (rd_look_q) begin
      if (rd_word_q == PTP_DELAY_LO_ADDR[AXI_ADDR_W-1:2]) rd_value_q <= delay_m[31:0];
      else if (rd_word_q == PTP_DELAY_HI_ADDR[AXI_ADDR_W-1:2]) rd_value_q <= delay_m[63:32];
      else if (rd_word_q == TS_EGRESS_DELAY_ADDR[AXI_ADDR_W-1:2]) rd_value_q <= ts_delay_m;
      else rd_value_q <= byte_time_m;
    end
  end

  a_setting_read :
  assert property (rvalid && rd_setting_q |-> rdata == rd_value_q && rresp == 2'd0);

  // COUNTERS
  // Words of the counter block past the last counter answer SLVERR, and
  // every counter is read-only.
  logic rd_count_q;
  logic rd_count_used_q;
  logic wr_count;

  assign wr_count = wr_word_q[AXI_ADDR_W-3:5] == COUNT_ADDR[AXI_ADDR_W-1:7];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count_q      <= 1'b0;
      rd_count_used_q <= 1'b0;
    end else if (arvalid && arready) begin
      rd_count_q      <= araddr[AXI_ADDR_W-1:7] == COUNT_ADDR[AXI_ADDR_W-1:7];
      rd_count_used_q <= 32'(araddr[6:2]) < COUNTERS;
    end
  end

  a_count_read_resp :
  assert property (rvalid && rd_count_q |-> rresp == (rd_count_used_q ? 2'd0 : 2'd2));
  a_count_write_resp :
  assert property (bvalid && wr_count |-> bresp == 2'd2);

  // INT_MISSED follows its events and CNT_CLEAR bit 17 two cycles later,
  // and a clear in the cycle of an event restarts the count at that event.
  logic [ 2:0] int_missed_q;
  logic        int_clear;
  logic        int_clear_q;
  logic [31:0] int_missed_m;

  assign int_clear = wr_now && wr_word_q == CNT_CLEAR_ADDR[AXI_ADDR_W-1:2]
      && wr_bits[int'(CNT_INT_MISSED)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_missed_q <= '0;
      int_clear_q  <= 1'b0;
      int_missed_m <= '0;
    end else begin
      int_missed_q <= int_missed;
      int_clear_q  <= int_clear;
      int_missed_m <= (int_clear_q ? 32'd0 : int_missed_m) + 32'(int_missed_q);
    end
  end

  a_int_missed_events :
  assert property (int_missed <= 3'd4);
  a_int_missed_count :
  assert property (int_missed_count == int_missed_m);

  // INTERRUPT
  // Not judged from the last reset edge, whose sampled level is from before
  // the reset
  a_irq_registered :
  assert property (rst_n |=> irq == $past(irq_level));

endmodule
