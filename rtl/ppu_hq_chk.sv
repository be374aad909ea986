// Assertions on the header queue and dispatcher, bound into ppu_hq.
module ppu_hq_chk
  import ppu_pkg::*;
#(
    parameter int DEPTH   = HQ_DEPTH,
    parameter int COUNT_W = $clog2(DEPTH + 1),
    parameter int ROOM_W  = $clog2(SEGS + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic     [     SEGS-1:0] win_valid,
    input win_t     [     SEGS-1:0] win_win,
    input logic     [   ROOM_W-1:0] win_room,
    input logic                     slot_req,
    input slot_t                    slot_slot,
    input logic                     slot_issue,
    input logic                     switch_req,
    input lane_in_t [          1:0] lane,
    input logic     [CNT_INC_W-1:0] hq_overflow,
    input logic     [  COUNT_W-1:0] count_q
);

  localparam int LANES = 2;
  localparam int SENT_W = $clog2(LANES + 1);

  // Shadow of the IDs in the queue, deep enough for a full queue and one
  // cycle of writes.
  localparam int SHADOW = 64;
  localparam int SHADOW_PTR_W = $clog2(SHADOW);

  logic [        ID_W-1:0] shadow_q[SHADOW];
  logic [            15:0] stamp_q [SHADOW];  // busy cycles counted at the write
  logic [SHADOW_PTR_W-1:0] wr_q;
  logic [SHADOW_PTR_W-1:0] rd_q;
  logic [  SHADOW_PTR_W:0] held_q;

  // WAIT BOUND
  // A window is on its lane within DEPTH / 2 + 1 cycles of the cycle that
  // accepted it, and each slot issued meanwhile adds one cycle. Slot cycles
  // are left out of busy_q, so the bound on the busy cycles between the two
  // is DEPTH / 2.
  localparam int WAIT_BOUND = DEPTH / 2;

  logic [15:0] busy_q;
  logic [15:0] busy_next;

  assign busy_next = busy_q + 16'(!slot_issue);

  // ACCEPTED AND SENT
  logic [ROOM_W-1:0] offered;
  logic [ROOM_W-1:0] accepted;
  logic [SENT_W-1:0] sent;
  logic              order_ok;
  logic              wait_ok;

  always_comb begin
    offered  = ROOM_W'($countones(win_valid));
    accepted = (offered < win_room) ? offered : win_room;
    sent     = SENT_W'(lane[0].pkt) + SENT_W'(lane[1].pkt);
    order_ok = 1'b1;
    if (lane[0].pkt && lane[0].meta.id != shadow_q[rd_q]) order_ok = 1'b0;
    if (lane[1].pkt && lane[1].meta.id != shadow_q[rd_q+1'b1]) order_ok = 1'b0;
    wait_ok = 1'b1;
    if (lane[0].pkt && busy_q - stamp_q[rd_q] > 16'(WAIT_BOUND)) wait_ok = 1'b0;
    if (lane[1].pkt && busy_q - stamp_q[rd_q+1'b1] > 16'(WAIT_BOUND)) wait_ok = 1'b0;
  end

  // LAST CYCLE
  logic  [CNT_INC_W-1:0] refused_q;
  logic                  issued_q;
  slot_t                 slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_q <= '0;
      issued_q  <= 1'b0;
    end else begin
      refused_q <= offered - accepted;
      issued_q  <= slot_issue;
    end
    slot_q <= slot_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q   <= '0;
      rd_q   <= '0;
      held_q <= '0;
      busy_q <= '0;
    end else begin
      for (int k = 0; k < SEGS; k++) begin
        if (k < int'(accepted)) begin
          shadow_q[wr_q+SHADOW_PTR_W'(k)] <= win_win[k].meta.id;
          stamp_q[wr_q+SHADOW_PTR_W'(k)]  <= busy_next;
        end
      end
      busy_q <= busy_next;
      wr_q   <= wr_q + SHADOW_PTR_W'(accepted);
      rd_q   <= rd_q + SHADOW_PTR_W'(sent);
      held_q <= held_q + (SHADOW_PTR_W + 1)'(accepted) - (SHADOW_PTR_W + 1)'(sent);
    end
  end

  // ORDER AND CONSERVATION
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
    (SHADOW_PTR_W + 1)'(count_q) == held_q - (SHADOW_PTR_W + 1)'(sent));

  a_no_dup :
  assert property (@(posedge clk) disable iff (!rst_n) (SHADOW_PTR_W + 1)'(sent) <= held_q);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_ok);

  a_not_over_full :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(DEPTH));

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(win_room) <= DEPTH - int'(count_q) && win_room <= ROOM_W'(SEGS));

  // The sampled reset is tested again because disable iff sees the new value
  // in the cycle that leaves reset, where the sampled room is still zero.
  a_room_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> int'(win_room) == ((DEPTH - int'(count_q) < SEGS) ? DEPTH - int'(count_q) : SEGS));

  a_room_in_reset :
  assert property (@(posedge clk) !rst_n |-> win_room == '0);

  a_refusals_counted :
  assert property (@(posedge clk) disable iff (!rst_n) hq_overflow == refused_q);

  // LANES
  a_lane1_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) lane[1].pkt |-> lane[0].pkt);

  a_slot_no_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane[0].slot || lane[1].slot |->
      lane[0].slot && lane[1].slot && !lane[0].pkt && !lane[1].pkt);

  a_never_both :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(lane[0].slot && lane[0].pkt) && !(lane[1].slot && lane[1].pkt));

  // The sampled rst_n is tested again, as in a_room_exact, because the
  // sampled count at the last edge of a one-cycle reset is the count from
  // before the reset.
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && count_q != '0 && !slot_req |=> lane[0].pkt);

  a_progress_two :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && count_q >= COUNT_W'(LANES) && !slot_req |=> lane[1].pkt);

  // BANKS
  // A switch request toggles the dispatch bank for the next cycle's
  // dispatch, so the lanes show it two cycles after the request.
  logic bank_q;
  logic lane_bank_q;
  logic switch_q;
  logic last_bank_q;
  logic switched_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q      <= 1'b0;
      lane_bank_q <= 1'b0;
      switch_q    <= 1'b0;
      last_bank_q <= 1'b0;
      switched_q  <= 1'b0;
    end else begin
      bank_q      <= bank_q ^ switch_req;
      lane_bank_q <= bank_q;
      switch_q    <= switch_req;
      if (lane[0].pkt) begin
        last_bank_q <= lane[0].bank;
        switched_q  <= 1'b0;
      end
      if (switch_q) switched_q <= 1'b1;
    end
  end

  a_lanes_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane[0].pkt && lane[1].pkt |-> lane[0].bank == lane[1].bank);

  a_bank_follows_switch :
  assert property (@(posedge clk) disable iff (!rst_n) lane[0].pkt |-> lane[0].bank == lane_bank_q);

  // The bank of dispatched windows moves only with a switch request that
  // came after the previous dispatch.
  a_bank_changes_on_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane[0].pkt && lane[0].bank != last_bank_q |-> switched_q);

  // MAINTENANCE SLOTS
  a_issue_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) slot_req |-> slot_issue);

  a_issue_only_on_req :
  assert property (@(posedge clk) slot_issue |-> slot_req && rst_n);

  a_slot_only_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) lane[0].slot || lane[1].slot |-> issued_q);

  a_slot_enters :
  assert property (@(posedge clk) disable iff (!rst_n) slot_issue |=> lane[0].slot);

  a_slot_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q |-> lane[0].data[SLOT_W-1:0] == slot_q);

  a_slot_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q |-> lane[1].data[SLOT_W-1:0] == slot_q);

  a_slot_rest_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane[0].slot |-> lane[0].data[WIN_W-1:SLOT_W] == '0 && lane[0].meta == '0
      && lane[1].data[WIN_W-1:SLOT_W] == '0 && lane[1].meta == '0);

endmodule
