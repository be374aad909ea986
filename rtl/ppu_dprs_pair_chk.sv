// Pairing outcome and buffer bank checks, bound into ppu_dprs_pair.
module ppu_dprs_pair_chk
  import ppu_pkg::*;
#(
    parameter int READ_SEGS = RD_SEGS,
    parameter int PAIRS = 3,
    parameter int GROUP_W = 2,
    parameter int COUNT_W = 20
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [          1:0]           rec_valid,
    input logic [          1:0][ID_W-1:0] rec_id,
    input logic [          1:0]           rec_drop,
    input logic [          1:0]           rec_err,
    input logic [          1:0]           rec_bank,
    input logic [          1:0]           rec_mark,
    input logic                           rec_ready,
    input logic [READ_SEGS-1:0]           pbr_valid,
    input logic [READ_SEGS-1:0]           pbr_sop,
    input logic [READ_SEGS-1:0][ID_W-1:0] pbr_id,
    input logic [READ_SEGS-1:0]           pbr_last,
    input logic                           pbr_ready,
    input logic [          1:0]           entered,
    input logic                           entered_bank,
    input logic                           force_on,
    input logic [    PAIRS-1:0]           fill_valid,
    input logic [    PAIRS-1:0]           alloc_valid,
    input logic                           ev_mismatch,
    input logic [  GROUP_W-1:0]           ev_finish,
    input logic [  GROUP_W-1:0]           ev_drops,
    input logic [  GROUP_W-1:0]           ev_dp_err,
    input logic [  COUNT_W-1:0]           wait_count,
    input logic [  COUNT_W-1:0]           old_count,
    input logic                           bank_turn,
    input logic [  GROUP_W-1:0]           taken_n,       // packets taken, by last offers
    input logic [  GROUP_W-1:0]           groups_taken,  // offers taken
    input logic [  GROUP_W-1:0]           record_pop_n,
    input logic                           mark_head,
    input logic                           slow_rec,
    input logic [      PAIRS:1]           buf_bank,
    input logic [      PAIRS:1]           fast_ok,
    input logic [      PAIRS:1]           rec_here,
    input logic [      PAIRS:1]           rec_bank_at,
    input logic [      PAIRS:1]           rec_marked,
    input logic [      PAIRS:1]           group_final,
    input logic [      PAIRS:1]           group_keep
);

  localparam logic [ID_W-1:0] HALF = ID_W'(2 ** (ID_W - 1));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // BANK COUNTS
  // The unit updates its full counts a cycle late, so wait_count and
  // old_count are the counts of the cycle before. The checker keeps the
  // counts of this cycle from the entries and the packets taken, and holds
  // the unit's to them a cycle later. A packet is taken at its last offer.
  logic [COUNT_W-1:0] ref_wait_q;  // entered and not yet taken
  logic [COUNT_W-1:0] ref_old_q;  // of those, the old bank's
  logic [COUNT_W-1:0] ref_wait_d;
  logic [COUNT_W-1:0] ref_old_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_wait_q <= '0;
      ref_old_q  <= '0;
      ref_wait_d <= '0;
      ref_old_d  <= '0;
    end else begin
      ref_wait_q <= ref_wait_q + COUNT_W'(entered) - COUNT_W'(taken_n);
      if (bank_turn) begin
        ref_old_q <= ref_wait_q - COUNT_W'(taken_n);
      end else if (ref_old_q < COUNT_W'(taken_n)) begin
        ref_old_q <= '0;
      end else begin
        ref_old_q <= ref_old_q - COUNT_W'(taken_n);
      end
      ref_wait_d <= ref_wait_q;
      ref_old_d  <= ref_old_q;
    end
  end

  // The count of packets entered and not taken never goes below zero
  a_wait_floor :
  assert property ((COUNT_W + 1)'(taken_n) <= (COUNT_W + 1)'(ref_wait_q) + (COUNT_W + 1)'(entered));

  logic [GROUP_W-1:0] finals_taken;

  always_comb begin
    finals_taken = '0;
    for (int g = 1; g <= PAIRS; g++) begin
      if (g <= int'(groups_taken) && group_final[g]) finals_taken += GROUP_W'(1);
    end
  end

  a_taken_by_last :
  assert property (taken_n == finals_taken);

  a_wait_count :
  assert property (wait_count == ref_wait_d);

  a_old_count :
  assert property (old_count == ref_old_d);

  a_old_within :
  assert property (ref_old_q <= ref_wait_q);

  // A turn of the entry bank comes only after the last switch ended, so
  // every packet of the bank before it has been taken.
  a_old_empty_at_turn :
  assert property (bank_turn |-> ref_old_q == '0);

  // A pair whose banks differ is never kept, and a marked record pairs with
  // no offer
  for (genvar g = 1; g <= PAIRS; g++) begin : g_group
    a_mismatch_discard :
    assert property (fast_ok[g] && rec_here[g] && rec_bank_at[g] != buf_bank[g] |-> !group_keep[g]);
    a_mark_never_pairs :
    assert property (fast_ok[g] |-> rec_here[g] && !rec_marked[g]);
  end

  // A marked record at the head leaves alone in its cycle, paired with
  // nothing, and counts once as a mismatch
  a_mark_discard :
  assert property (mark_head |-> record_pop_n == GROUP_W'(1) && groups_taken == '0 && alloc_valid == '0);
  // The sampled rst_n is tested again because disable iff sees the new value
  // at the last edge of a one-cycle reset, where the sampled values still
  // come from before the reset.
  a_mark_mismatch :
  assert property (rst_n && mark_head |=> ev_mismatch && ev_finish == '0);
  a_mark_at_head :
  assert property (rec_here[1] && rec_marked[1] |-> mark_head);

  // Every offer pairs with at most one record, and a record leaves with at
  // most one offer
  a_offer_one_record :
  assert property (!mark_head && !slow_rec |-> record_pop_n <= groups_taken);
  a_record_alone :
  assert property (mark_head || slow_rec |-> record_pop_n <= GROUP_W'(1) && groups_taken == '0);
  a_jobs_per_offer :
  assert property ($countones(alloc_valid) <= int'(groups_taken));

  // BANK OF EACH OFFER
  // The n-th packet whose last offer is taken has the bank of the n-th lane
  // entry, kept here as a plain queue, and every offer of a packet has its
  // bank. The offers taken in one cycle all have one bank, so the kept
  // copies paired up to the last old-bank offer of a switch are all old,
  // which the end of the switch relies on (ppu_dprs_bank).
  logic entry_fifo[$];
  logic bank_ok;
  logic entry_ok;
  logic one_bank_ok;
  logic waiting_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_fifo.delete();
      bank_ok     <= 1'b1;
      entry_ok    <= 1'b1;
      one_bank_ok <= 1'b1;
      waiting_ok  <= 1'b1;
    end else begin
      automatic logic ok = 1'b1;
      automatic logic present = 1'b1;
      automatic logic one = 1'b1;
      automatic logic waiting = 1'b1;

      // The bank of group g is at the position of the last offers ahead of
      // it in this cycle, taken now or still waiting
      automatic int ahead = 0;
      for (int g = 1; g <= PAIRS; g++) begin
        automatic logic taken = g <= int'(groups_taken);
        if (ahead >= entry_fifo.size()) begin
          if (taken) present = 1'b0;
        end else if (entry_fifo[ahead] != buf_bank[g]) begin
          if (taken) ok = 1'b0;
          else waiting = 1'b0;
        end
        if (taken && ahead < entry_fifo.size() && entry_fifo[ahead] != entry_fifo[0]) begin
          one = 1'b0;
        end
        if (group_final[g]) ahead++;
      end

      for (int g = 1; g <= int'(taken_n) && entry_fifo.size() > 0; g++) begin
        void'(entry_fifo.pop_front());
      end
      for (int k = 0; k < int'(entered); k++) entry_fifo.push_back(entered_bank);
      waiting_ok  <= waiting;
      bank_ok     <= ok;
      entry_ok    <= present;
      one_bank_ok <= one;
    end
  end

  a_buffer_bank :
  assert property (bank_ok);
  a_entry_first :
  assert property (entry_ok);
  a_take_one_bank :
  assert property (one_bank_ok);
  a_waiting_bank :
  assert property (waiting_ok);

  // REFERENCE PAIRING
  // Records and buffer SOPs queue in arrival order, and the pairing rule of
  // the specification runs on the heads, with the bank of each buffer packet
  // from its lane entry. The unit can only be behind it. A forced switch end
  // discards by timing, so the bounds stop once it has been on.
  typedef struct {
    logic [ID_W-1:0] id;
    logic            keep;
    logic            drop;
    logic            bank;
    logic            mark;
  } rec_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic            last_offer;
  } offer_t;

  rec_t                   rec_fifo     [$];
  offer_t                 buf_fifo     [$];
  logic                   ref_bank     [$];
  int unsigned            kept_q;
  int unsigned            mismatch_q;
  int unsigned            drops_q;
  int unsigned            dp_err_q;
  int unsigned            finish_q;
  int unsigned            fills_q;
  int unsigned            mismatches_q;
  int unsigned            got_drops_q;
  int unsigned            got_dp_err_q;
  int unsigned            got_finish_q;
  logic                   forced_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_fifo.delete();
      buf_fifo.delete();
      ref_bank.delete();
      kept_q       <= 0;
      mismatch_q   <= 0;
      drops_q      <= 0;
      dp_err_q     <= 0;
      finish_q     <= 0;
      fills_q      <= 0;
      mismatches_q <= 0;
      got_drops_q  <= 0;
      got_dp_err_q <= 0;
      got_finish_q <= 0;
      forced_q     <= 1'b0;
    end else begin
      automatic int unsigned kept = kept_q;
      automatic int unsigned mismatch = mismatch_q;
      automatic int unsigned drops = drops_q;
      automatic int unsigned dp_err = dp_err_q;
      automatic int unsigned finish = finish_q;

      if (rec_valid[0] && rec_ready) begin
        for (int k = 0; k < 2; k++) begin
          if (rec_valid[k]) begin
            automatic rec_t rec;
            rec.id   = rec_id[k];
            rec.keep = !rec_drop[k] && !rec_err[k];
            rec.drop = rec_drop[k];
            rec.bank = rec_bank[k];
            rec.mark = rec_mark[k];
            rec_fifo.push_back(rec);
          end
        end
      end
      if ((|pbr_valid) && pbr_ready) begin
        for (int s = 0; s < READ_SEGS; s++) begin
          if (pbr_valid[s] && pbr_sop[s]) buf_fifo.push_back('{pbr_id[s], pbr_last[s]});
        end
      end
      for (int k = 0; k < int'(entered); k++) ref_bank.push_back(entered_bank);

      // A marked record is discarded at the head with no offer. Only the
      // last offer of a packet takes its lane entry and finishes it.
      forever begin
        automatic logic [ID_W-1:0] d;
        if (rec_fifo.size() > 0 && rec_fifo[0].mark) begin
          mismatch++;
          void'(rec_fifo.pop_front());
          continue;
        end
        if (rec_fifo.size() == 0 || buf_fifo.size() == 0 || ref_bank.size() == 0) break;
        d = rec_fifo[0].id - buf_fifo[0].id;
        if (d == '0) begin
          automatic logic bank = ref_bank[0];
          if (buf_fifo[0].last_offer) void'(ref_bank.pop_front());
          if (rec_fifo[0].keep && rec_fifo[0].bank == bank) begin
            kept++;
          end else begin
            if (buf_fifo[0].last_offer) finish++;
            if (rec_fifo[0].drop) drops++;
            else dp_err++;
          end
          void'(rec_fifo.pop_front());
          void'(buf_fifo.pop_front());
        end else if (d < HALF) begin
          mismatch++;
          if (buf_fifo[0].last_offer) begin
            finish++;
            void'(ref_bank.pop_front());
          end
          void'(buf_fifo.pop_front());
        end else begin
          mismatch++;
          void'(rec_fifo.pop_front());
        end
      end

      kept_q       <= kept;
      mismatch_q   <= mismatch;
      drops_q      <= drops;
      dp_err_q     <= dp_err;
      finish_q     <= finish;
      fills_q      <= fills_q + $countones(fill_valid);
      mismatches_q <= mismatches_q + int'(ev_mismatch);
      got_drops_q  <= got_drops_q + int'(ev_drops);
      got_dp_err_q <= got_dp_err_q + int'(ev_dp_err);
      got_finish_q <= got_finish_q + int'(ev_finish);
      if (force_on) forced_q <= 1'b1;
    end
  end

  // OUTCOMES
  // A fill only for a kept pair, and each event only for an outcome of the
  // rule.
  a_fill_kept :
  assert property (fills_q <= kept_q);
  a_mismatch_rule :
  assert property (forced_q || mismatches_q <= mismatch_q);
  a_drops_rule :
  assert property (forced_q || got_drops_q <= drops_q);
  a_dp_err_rule :
  assert property (forced_q || got_dp_err_q <= dp_err_q);
  a_finish_rule :
  assert property (forced_q || got_finish_q <= finish_q);

endmodule
