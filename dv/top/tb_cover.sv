// Test plan cover points seen at the ports and unit boundaries of ppu_top.
module tb_cover
  import ppu_pkg::*;
(
  input logic                           clk,
  input logic                           rst_n,
  input logic [SEGS-1:0]                rx_valid,
  input logic [SEGS-1:0]                rx_sop,
  input logic [SEGS-1:0]                rx_eop,
  input logic [SEGS-1:0]                rx_err,
  input logic [SEGS-1:0]                tx_valid,
  input logic [SEGS-1:0]                tx_eop,
  input logic [SEGS-1:0]                tx_err,
  input logic                           tx_ready,
  input logic [1:0]                     phv_valid,
  input logic [2*META_W-1:0]            phv_meta,
  input logic                           slot_issue,
  input slot_t                          slot,
  input lane_in_t [1:0]                 lanes,
  input logic                           bank_pending,
  input logic                           bank_active,
  input logic                           bank_force,
  input logic [1:0]                     rtn_valid,
  input logic                           rtn_ready,
  input logic [2*META_W-1:0]            rtn_meta,
  input logic                           axi_aw_taken,
  input logic [AXI_ADDR_W-1:0]          axi_awaddr,
  input logic                           axi_w_taken,
  input logic [AXI_DATA_W-1:0]          axi_wdata,
  input logic                           axi_b_taken,
  input logic [1:0]                     axi_bresp,
  input logic [2:0]                     ev_pkts_in,
  input logic [2:0]                     ev_bus_idle_data,
  input logic [2:0]                     ev_bus_sop_open,
  input logic [2:0]                     ev_bus_eop_idle,
  input logic [2:0]                     ev_hq_overflow,
  input logic                           ev_tbl_parity,
  input logic [1:0]                     ev_phvs_out,
  input logic [ERR_CLASSES-1:0][1:0]    ev_err_class,
  input logic [2:0]                     ev_pkts_out,
  input logic [1:0]                     ev_dp_err,
  input logic [1:0]                     ev_mau_mismatch,
  input logic [1:0]                     ev_drops
);

  import "DPI-C" function int tb_cover_kind(input int unsigned id, input string text);
  import "DPI-C" function int tb_cover_count(input string what);

  // header-valid bits of the test graphs
  localparam int HV_IPV6_EXT = 10;
  localparam int HV_MPLS     = 7;
  localparam int HV_GENEVE   = 12;

  // BUS
  // A whole packet in every segment of one beat
  logic four_min_starts;

  assign four_min_starts = &rx_valid && &rx_sop && &rx_eop;

  // Packet starts over the last 16 beats. Line rate for 64-byte frames is
  // 1.79 starts a cycle, so 24 or more is taken as line rate.
  localparam int RATE_BEATS = 16;
  localparam int RATE_STARTS = 24;

  logic [RATE_BEATS-1:0][2:0] starts_q;
  logic [7:0]                 starts_sum;
  logic                       line_rate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starts_q <= '0;
    end else begin
      starts_q <= {starts_q[RATE_BEATS-2:0], 3'($countones(rx_valid & rx_sop))};
    end
  end

  always_comb begin
    starts_sum = '0;
    for (int b = 0; b < RATE_BEATS; b++) starts_sum += 8'(starts_q[b]);
  end

  assign line_rate = starts_sum >= 8'(RATE_STARTS);

  logic rx_err_seen;
  logic tx_err_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_err_seen <= 1'b0;
    end else if (|(rx_valid & rx_eop & rx_err)) begin
      rx_err_seen <= 1'b1;
    end
  end

  assign tx_err_frame = |(tx_valid & tx_eop & tx_err) && tx_ready;

  // PHV PORT
  phv_meta_t [1:0] meta;
  logic      [1:0] ipv6_ext_across;
  logic      [1:0] mpls_deep;
  logic      [1:0] geneve_zero;
  logic      [1:0] geneve_max;
  logic      [1:0][ERR_CLASSES:0] err_seen;

  assign meta = phv_meta;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      ipv6_ext_across[l] = phv_valid[l] && meta[l].err_code == ERR_OVERRUN && meta[l].hv_parse[HV_IPV6_EXT];
      mpls_deep[l]       = phv_valid[l] && meta[l].err_code == ERR_DEPTH && meta[l].hv_parse[HV_MPLS];
      for (int e = 0; e <= ERR_CLASSES; e++) begin
        err_seen[l][e] = phv_valid[l] && meta[l].err_code == err_code_e'(e);
      end
    end
  end

  // The bench names the packet of each PHV. The largest option length
  // (63 words) runs past the window.
  always_ff @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      geneve_zero[l] <= 1'b0;
      geneve_max[l]  <= 1'b0;
      if (phv_valid[l]) begin
        geneve_zero[l] <= meta[l].hv_parse[HV_GENEVE] && meta[l].err_code == ERR_NONE
                          && tb_cover_kind(32'(meta[l].id), "geneve0") != 0;
        geneve_max[l]  <= meta[l].err_code == ERR_OVERRUN && tb_cover_kind(32'(meta[l].id), "geneve63") != 0;
      end
    end
  end

  // MAINTENANCE SLOTS
  // A commit travels down the lanes between packets. It lands on a stage
  // that a packet has just left when packets entered within the lane depth
  // before it and another follows within a few cycles.
  localparam int LANE_DEPTH = 48;

  logic [1:0] lane_pkt;
  logic       commit_issue;
  logic [6:0] since_pkt;
  logic       lane_occupied;

  assign lane_pkt     = {lanes[1].pkt, lanes[0].pkt};
  assign commit_issue = slot_issue && slot.op == SLOT_COMMIT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_pkt <= '1;
    end else if (|lane_pkt) begin
      since_pkt <= '0;
    end else if (since_pkt != '1) begin
      since_pkt <= since_pkt + 7'd1;
    end
  end

  assign lane_occupied = since_pkt < 7'(LANE_DEPTH);

  // CONFIGURATION BANKS
  // Bank of every PHV sent, by ID, to tell a return that names the other bank
  localparam logic [AXI_ADDR_W-1:0] ADDR_CMD     = 16'h0020;
  localparam logic [AXI_ADDR_W-1:0] ADDR_DP_LOW  = 16'h1000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_DP_HIGH = 16'h1B1C;
  localparam int                    CMD_BANK_BIT = 12;

  logic [2**ID_W-1:0]      sent_bank;
  phv_meta_t [1:0]         rtn;
  logic                    wrong_bank_rtn;
  logic [AXI_ADDR_W-1:0]   write_addr;
  logic [AXI_DATA_W-1:0]   write_data;
  logic                    old_bank_write;
  logic                    old_write_refused;
  logic                    pending_q;
  logic                    id_top_seen;
  logic [1:0]              wrap_entry;
  logic [1:0]              old_parity_phv;

  assign rtn = rtn_meta;

  always_ff @(posedge clk) begin
    for (int l = 0; l < 2; l++)
      if (phv_valid[l]) sent_bank[meta[l].id] <= meta[l].bank;
  end

  always_comb begin
    wrong_bank_rtn = 1'b0;
    for (int l = 0; l < 2; l++)
      if (rtn_valid[0] && rtn_ready && rtn_valid[l] && rtn[l].bank != sent_bank[rtn[l].id]) wrong_bank_rtn = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (axi_aw_taken) write_addr <= axi_awaddr;
    if (axi_w_taken) write_data <= axi_wdata;
  end

  // A deparse word or a commit that names the bank that is not active
  assign old_bank_write = (write_addr >= ADDR_DP_LOW && write_addr <= ADDR_DP_HIGH && write_addr[11] != bank_active) ||
                          (write_addr == ADDR_CMD && write_data[1:0] == 2'd1 && write_data[CMD_BANK_BIT] != bank_active);
  assign old_write_refused = axi_b_taken && axi_bresp == 2'd2 && bank_pending && old_bank_write;

  always_ff @(posedge clk) begin
    pending_q <= bank_pending;
    if (!rst_n) begin
      id_top_seen <= 1'b0;
    end else if ((lanes[0].pkt && lanes[0].meta.id == '1) || (lanes[1].pkt && lanes[1].meta.id == '1)) begin
      id_top_seen <= 1'b1;
    end
  end

  // IDs 0xFFFF and 0 often enter in one cycle, in lanes 0 and 1
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      wrap_entry[l]     = lanes[l].pkt && lanes[l].meta.id == '0 &&
                          (id_top_seen || (l == 1 && lanes[0].pkt && lanes[0].meta.id == '1));
      old_parity_phv[l] = phv_valid[l] && meta[l].err_code == ERR_PARITY && meta[l].bank != bank_active;
    end
  end

  // Copies that pairing made by the request cycle are old. A switch can end
  // while the held egress still carries one of them, from an earlier offer
  // of a packet that finished by the discard of its last offer. The copy
  // counts and the ring of last-offer flags are read inside the realigner
  // core, because no unit boundary carries them.
  logic [7:0] old_copies_q;  // copies made by the request cycle
  logic [7:0] copies_taken;  // copies whose EOP was taken on tx
  logic       old_earlier_held;

  always_ff @(posedge clk) begin
    if (bank_pending && !pending_q) old_copies_q <= ppu_top.u_dprs.u_rlgn.u_core.jobs_made_q;
  end

  assign copies_taken = ppu_top.u_dprs.u_rlgn.u_core.jobs_sent_q - 8'($countones(tx_valid & tx_eop));
  assign old_earlier_held = |tx_valid && !tx_ready && (old_copies_q - copies_taken - 8'd1) < 8'd127 &&
                            !ppu_top.u_dprs.u_rlgn.u_core.job_final_q[copies_taken[5:0]];

  // RESET
  logic busy_q;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    busy_q  <= |rx_valid || |tx_valid || |phv_valid;
  end

  // EGRESS CHECKS
  int tails;
  int runts;
  int all_ones;

  always_ff @(posedge clk) begin
    tails    <= tb_cover_count("tails");
    runts    <= tb_cover_count("runts");
    all_ones <= tb_cover_count("all_ones");
  end

  // CORNER CASES
  c_four_min_starts: cover property (@(posedge clk) rst_n && four_min_starts);
  c_ipv6_ext_across: cover property (@(posedge clk) rst_n && |ipv6_ext_across);
  c_geneve_opt_zero: cover property (@(posedge clk) rst_n && |geneve_zero);
  c_geneve_opt_max: cover property (@(posedge clk) rst_n && |geneve_max);
  c_mpls_deeper: cover property (@(posedge clk) rst_n && |mpls_deep);
  c_commit_among_packets: cover property (@(posedge clk) disable iff (!rst_n)
      commit_issue && lane_occupied ##[1:8] |lane_pkt);
  c_decap_tail1: cover property (@(posedge clk) rst_n && tails > 0 && $changed(tails));

  // PARSE ERRORS
  c_err_none: cover property (@(posedge clk) rst_n && (err_seen[0][ERR_NONE] || err_seen[1][ERR_NONE]));
  c_err_no_match: cover property (@(posedge clk) rst_n && (err_seen[0][ERR_NO_MATCH] || err_seen[1][ERR_NO_MATCH]));
  c_err_overrun: cover property (@(posedge clk) rst_n && (err_seen[0][ERR_OVERRUN] || err_seen[1][ERR_OVERRUN]));
  c_err_depth: cover property (@(posedge clk) rst_n && (err_seen[0][ERR_DEPTH] || err_seen[1][ERR_DEPTH]));
  c_err_parity: cover property (@(posedge clk) rst_n && (err_seen[0][ERR_PARITY] || err_seen[1][ERR_PARITY]));
  c_err_csum: cover property (@(posedge clk) rst_n && (err_seen[0][ERR_CSUM] || err_seen[1][ERR_CSUM]));

  // EGRESS
  c_runt_padded: cover property (@(posedge clk) rst_n && runts > 0 && $changed(runts));
  c_udp_all_ones_checked: cover property (@(posedge clk) rst_n && all_ones > 0 && $changed(all_ones));
  c_rx_err_to_tx_err: cover property (@(posedge clk) rst_n && rx_err_seen && tx_err_frame);
  c_bank_switch_held: cover property (@(posedge clk) rst_n && bank_pending && !tx_ready);

  // CONFIGURATION BANKS
  c_bank_force_taken: cover property (@(posedge clk) rst_n && bank_pending && bank_force);
  c_bank_mismatch_discard: cover property (@(posedge clk) disable iff (!rst_n)
      wrong_bank_rtn ##[1:64] ev_dp_err != '0);
  c_bank_old_write_refused: cover property (@(posedge clk) rst_n && old_write_refused);
  c_bank_live_commit_pending: cover property (@(posedge clk)
      rst_n && bank_pending && commit_issue && slot.bank == bank_active);
  c_bank_reset_pending: cover property (@(posedge clk) rst_n_q && !rst_n && pending_q);
  c_bank_wrap_pending: cover property (@(posedge clk) rst_n && bank_pending && |wrap_entry);
  c_bank_parity_standby_commit: cover property (@(posedge clk)
      rst_n && commit_issue && slot.bad_parity && slot.bank != bank_active);
  c_bank_parity_old_phv: cover property (@(posedge clk) rst_n && |old_parity_phv);
  c_bank_end_earlier_held: cover property (@(posedge clk)
      rst_n && rst_n_q && pending_q && !bank_pending && old_earlier_held);

  // BUS FAULTS
  c_fault_data_idle: cover property (@(posedge clk) rst_n && ev_bus_idle_data != '0);
  c_fault_sop_open: cover property (@(posedge clk) rst_n && ev_bus_sop_open != '0);
  c_fault_eop_idle: cover property (@(posedge clk) rst_n && ev_bus_eop_idle != '0);

  // SLOTS AND RESET
  c_slot_at_line_rate: cover property (@(posedge clk) rst_n && slot_issue && line_rate);
  c_reset_mid_traffic: cover property (@(posedge clk) rst_n_q && !rst_n && busy_q);

  // COUNTERS
  c_cnt_pkts_in: cover property (@(posedge clk) rst_n && ev_pkts_in != '0);
  c_cnt_phvs_out: cover property (@(posedge clk) rst_n && ev_phvs_out != '0);
  c_cnt_pkts_out: cover property (@(posedge clk) rst_n && ev_pkts_out != '0);
  c_cnt_hq_overflow: cover property (@(posedge clk) rst_n && ev_hq_overflow != '0);
  c_cnt_bus_idle_data: cover property (@(posedge clk) rst_n && ev_bus_idle_data != '0);
  c_cnt_bus_sop_open: cover property (@(posedge clk) rst_n && ev_bus_sop_open != '0);
  c_cnt_bus_eop_idle: cover property (@(posedge clk) rst_n && ev_bus_eop_idle != '0);
  c_cnt_err_no_match: cover property (@(posedge clk) rst_n && ev_err_class[ERR_NO_MATCH-1] != '0);
  c_cnt_err_overrun: cover property (@(posedge clk) rst_n && ev_err_class[ERR_OVERRUN-1] != '0);
  c_cnt_err_depth: cover property (@(posedge clk) rst_n && ev_err_class[ERR_DEPTH-1] != '0);
  c_cnt_err_parity: cover property (@(posedge clk) rst_n && ev_err_class[ERR_PARITY-1] != '0);
  c_cnt_err_csum: cover property (@(posedge clk) rst_n && ev_err_class[ERR_CSUM-1] != '0);
  c_cnt_dp_err: cover property (@(posedge clk) rst_n && ev_dp_err != '0);
  c_cnt_mau_mismatch: cover property (@(posedge clk) rst_n && ev_mau_mismatch != '0);
  c_cnt_drops: cover property (@(posedge clk) rst_n && ev_drops != '0);
  c_cnt_tbl_parity: cover property (@(posedge clk) rst_n && ev_tbl_parity);

endmodule
