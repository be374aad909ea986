// Assertions on the deparser bank state and the in-flight counts.
module ppu_dprs_bank_chk #(
    parameter int COUNT_W  = 20,
    parameter int FINISH_W = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] lane_pkt,
    input logic [         1:0] lane_bank,
    input logic                switch_req,
    input logic                force_req,
    input logic [         1:0] entered,
    input logic                entered_bank,
    input logic [FINISH_W-1:0] finished,
    input logic [ COUNT_W-1:0] inflight,
    input logic [ COUNT_W-1:0] old,
    input logic                counting,
    input logic                settled,
    input logic                pending,
    input logic                switch_done,
    input logic                aged,
    input logic                force_on
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // COUNTS
  logic [COUNT_W:0] inflight_wide;

  assign inflight_wide = (COUNT_W + 1)'(inflight) + (COUNT_W + 1)'(entered);

  a_inflight_floor :
  assert property ((COUNT_W + 1)'(finished) <= inflight_wide);

  a_inflight_ceiling :
  assert property (inflight_wide - (COUNT_W + 1)'(finished) < (COUNT_W + 1)'(2 ** COUNT_W));

  a_old_within :
  assert property (counting |-> old <= inflight);

  // SWITCH END
  a_switch_idle :
  assert property (switch_req |-> !pending);

  a_force_pending :
  assert property (force_req |-> pending);

  // Reset clears pending as well. After a reset of one cycle the first edge
  // out of it sees that fall with the disable off, so a fall counts as a
  // switch end only when rst_n was high at the edge before.
  a_end_at_zero :
  assert property ($past(rst_n) && $fell(pending) |-> $past(settled && counting && old == '0));

  a_done_on_fall :
  assert property (switch_done |-> !pending && $past(pending));

  a_fall_done :
  assert property ($past(rst_n) && $fell(pending) |-> switch_done);

  a_done_once :
  assert property (switch_done |=> !switch_done);

  a_force_late :
  assert property (force_on |-> aged && pending);

  // BOUND OF THE SWITCH END
  // A switch ends within 64 cycles of the finish of its last old-bank
  // packet, or of its request cycle when no old packet is left then, and
  // not before that finish, whatever the egress does with new-bank packets.
  // STATUS reads the pending flag as it is, and IRQ_STATUS bit 6 is set two
  // cycles after switch_done (ppu_cfg_evt), so the end must come here by the
  // 62nd cycle.
  //
  // The check works from the unit's ports alone. switch_req comes in the
  // cycle after the request cycle, and pairing sees the switch in the third
  // cycle after switch_req, so a packet taken then or earlier is old. From
  // the next cycle old_waiting says that old buffer packets are left.
  // finals_made counts the kept copies of last offers paired, a cycle late,
  // and finals_sent those sent, in the same order. Only these copies finish
  // a packet, and a copy of an earlier offer is not counted. Pairing takes
  // packets of one bank in a cycle (ppu_dprs_pair_chk), so every such copy
  // paired while old packets could be taken is old. The latest possible old
  // finish is then the last cycle that may take an old packet at pairing, or
  // the last cycle that sends a copy counted so, and the request cycle
  // before both. A packet taken by the third cycle after switch_req stands
  // for a finish in that cycle, so a switch with no old packet left gets up
  // to four cycles more than the specification gives it.
  //
  // The unit's bind connects its state, so its ports are read here by name.
  localparam int END_LIMIT = 62;
  localparam int TURN_SEEN = 3;  // switch_req to the cycle pairing sees the switch
  localparam int AGE_TOP = 7;

  logic       old_waiting;
  logic [7:0] finals_made;
  logic [7:0] finals_sent;

  assign old_waiting = ppu_dprs_bank.old_waiting;
  assign finals_made = ppu_dprs_bank.finals_made;
  assign finals_sent = ppu_dprs_bank.finals_sent;

  logic              sw_q;  // a switch is pending since switch_req
  logic [       2:0] age_q;  // cycles since switch_req, up to AGE_TOP
  logic              waiting_q;  // old_waiting of the cycle before
  logic              marked_q;  // every old packet has been taken at pairing
  logic [       7:0] mark_q;  // old last-offer copies paired, wrapping
  logic [       7:0] mark_d;  // mark_q of the cycle before
  logic [       7:0] sent_d;  // finals_sent of the cycle before
  logic              finished_q;  // every old packet has finished
  int unsigned       since_q;  // cycles since the latest possible old finish
  logic              old_take;  // pairing may take an old packet in this cycle
  logic              old_sent;  // an old last-offer copy was sent in the cycle before
  logic              sent_past;  // every last-offer copy up to the mark has been sent

  assign old_take   = (age_q <= 3'(TURN_SEEN)) || old_waiting;
  assign sent_past  = ((finals_sent - mark_q) < 8'd128);
  // The first copy sent in the cycle before was paired before the mark of
  // that cycle, which counts every copy paired three cycles back or more
  assign old_sent   = (age_q >= 3'd2) && (finals_sent != sent_d) && ((sent_d - mark_d) >= 8'd128);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sw_q       <= 1'b0;
      age_q      <= '0;
      waiting_q  <= 1'b0;
      marked_q   <= 1'b0;
      mark_q     <= '0;
      mark_d     <= '0;
      sent_d     <= '0;
      finished_q <= 1'b0;
      since_q    <= 0;
    end else begin
      waiting_q <= old_waiting;
      mark_d    <= mark_q;
      sent_d    <= finals_sent;
      if (switch_req) begin
        sw_q       <= 1'b1;
        age_q      <= 3'd1;
        marked_q   <= 1'b0;
        mark_q     <= finals_made;
        finished_q <= 1'b0;
        since_q    <= 1;
      end else if (sw_q) begin
        if (switch_done) sw_q <= 1'b0;
        if (age_q != 3'(AGE_TOP)) age_q <= age_q + 3'd1;
        // finals_made counts the copies paired up to the cycle before,
        // which may be old while that cycle could take old packets
        if (!marked_q) begin
          if (age_q <= 3'(TURN_SEEN + 1) || waiting_q) begin
            mark_q <= finals_made;
          end else begin
            marked_q <= 1'b1;
          end
        end
        if (marked_q && sent_past) finished_q <= 1'b1;
        if (old_take) begin
          since_q <= 1;
        end else if (old_sent) begin
          since_q <= 2;
        end else if (since_q < END_LIMIT + 8) begin
          since_q <= since_q + 1;
        end
      end
    end
  end

  a_end_bound :
  assert property (sw_q && finished_q && since_q >= END_LIMIT |-> !pending);

  a_end_after_old :
  assert property (switch_done |-> finished_q);

  // RELEASE OF THE OLD BANK
  // The release names the last window that entered up to the cycle after
  // switch_req, taken here from the lanes as they are, and is sent once, in
  // the first cycle of the force.
  logic [              1:0]                    lane_pkt_now;
  logic [              1:0][ppu_pkg::ID_W-1:0] lane_id;
  logic                                        release_req;
  logic [ppu_pkg::ID_W-1:0]                    release_id;

  assign lane_pkt_now = {ppu_dprs_bank.lanes.lane[1].pkt, ppu_dprs_bank.lanes.lane[0].pkt};
  assign lane_id      = {ppu_dprs_bank.lanes.lane[1].meta.id, ppu_dprs_bank.lanes.lane[0].meta.id};
  assign release_req  = ppu_dprs_bank.release_req;
  assign release_id   = ppu_dprs_bank.release_id;

  logic                     entry_seen_q;
  logic [ppu_pkg::ID_W-1:0] entry_id_q;
  logic                     switch_d;
  logic                     named_q;
  logic [ppu_pkg::ID_W-1:0] named_id_q;
  logic                     force_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_seen_q <= 1'b0;
      entry_id_q   <= '0;
      switch_d     <= 1'b0;
      named_q      <= 1'b0;
      named_id_q   <= '0;
      force_d      <= 1'b0;
    end else begin
      switch_d <= switch_req;
      force_d  <= force_on;
      for (int k = 0; k < 2; k++) begin
        if (lane_pkt_now[k]) begin
          entry_seen_q <= 1'b1;
          entry_id_q   <= lane_id[k];
        end
      end
      if (switch_d) begin
        named_q    <= entry_seen_q || (lane_pkt_now != '0);
        named_id_q <= lane_pkt_now[1] ? lane_id[1] : lane_pkt_now[0] ? lane_id[0] : entry_id_q;
      end
    end
  end

  a_release_at_force :
  assert property (release_req |-> force_on && !force_d);

  a_release_named :
  assert property (release_req |-> named_q && release_id == named_id_q);

  a_release_sent :
  assert property (force_on && !force_d && named_q |-> release_req);

  // LANE ENTRY BANK
  // The dispatcher tags every window with its own copy of the bank, which
  // must agree with the bank given to the entry here.
  logic [1:0] lane_pkt_q;
  logic [1:0] lane_bank_q;

  always_ff @(posedge clk) begin
    lane_pkt_q  <= rst_n ? lane_pkt : '0;
    lane_bank_q <= lane_bank;
  end

  for (genvar k = 0; k < 2; k++) begin : g_lane
    a_lane_bank :
    assert property (lane_pkt_q[k] |-> lane_bank_q[k] == entered_bank);
  end

endmodule
