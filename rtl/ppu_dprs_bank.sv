// Configuration bank state of the deparser and the end of a bank switch.
module ppu_dprs_bank
  import ppu_pkg::*;
#(
    parameter int COUNT_W = 20,  // packets between lane entry and finish
    parameter int FINISH_W = 3,  // packets finished a cycle
    parameter int FORCE_DELAY = 64  // request cycle to the first forced discard
) (
    input logic            clk,
    input logic            rst_n,
          ppu_lane_if.mon  lanes,
          ppu_dcfg_if.dprs dcfg,

    // REALIGNER
    input  logic [FINISH_W-1:0] finished,      // packets that finished this cycle
    input  logic [         7:0] finals_made,   // kept copies of last offers paired, wrapping
    input  logic [         7:0] finals_sent,   // kept copies of last offers sent, wrapping
    input  logic                old_waiting,   // old buffer packets not yet paired
    output logic [         1:0] entered,       // lane entries, one cycle late
    output logic                entered_bank,  // their bank
    output logic                force_on,      // discard old packets without a return

    // RELEASE OF THE OLD BANK
    output logic            release_req,  // force-complete took effect
    output logic [ID_W-1:0] release_id    // last window that entered on the old bank
);

  localparam int AGE_W = $clog2(FORCE_DELAY);
  localparam int SETTLE = 8;  // cycles after the switch until pairing shows old packets

  // LANE ENTRIES
  // Entries are taken a cycle late, and the switch is delayed to match. A
  // window enters with the new bank from the third cycle after the request
  // cycle, which is the second cycle after switch_req.
  logic [         1:0] entered_q;
  logic [         1:0] switch_q;
  logic                entered_bank_q;
  logic [FINISH_W-1:0] finished_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entered_q      <= '0;
      switch_q       <= '0;
      entered_bank_q <= 1'b0;
      finished_q     <= '0;
    end else begin
      entered_q      <= 2'(lanes.lane[0].pkt) + 2'(lanes.lane[1].pkt);
      switch_q       <= {switch_q[0], dcfg.switch_req};
      entered_bank_q <= entered_bank_q ^ switch_q[1];
      finished_q     <= finished;
    end
  end

  assign entered      = entered_q;
  assign entered_bank = entered_bank_q;

  // LAST WINDOW ON THE OLD BANK
  // last_id_q holds the newest window that entered up to the cycle before,
  // so at switch_q[1] it is the last one on the old bank.
  logic            seen_q;
  logic [ID_W-1:0] last_id_q;
  logic            old_seen_q;
  logic [ID_W-1:0] old_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q     <= 1'b0;
      old_seen_q <= 1'b0;
    end else begin
      if (lanes.lane[0].pkt || lanes.lane[1].pkt) seen_q <= 1'b1;
      if (switch_q[1]) old_seen_q <= seen_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lanes.lane[1].pkt) begin
      last_id_q <= lanes.lane[1].meta.id;
    end else if (lanes.lane[0].pkt) begin
      last_id_q <= lanes.lane[0].meta.id;
    end
    if (switch_q[1]) old_id_q <= last_id_q;
  end

  // IN-FLIGHT COUNTS
  // Packets are paired in lane entry order, so the old bank's packets are
  // the first old_q to finish after the snapshot. A discard at pairing can
  // overtake kept copies that are still leaving, so the switch also waits
  // for every kept copy of a last offer paired up to the last old buffer
  // packet. Pairing takes no new-bank packet in a cycle that takes an old
  // one, so these are all old, and a new-bank packet held on the egress
  // never holds the end. A copy of an earlier offer finishes no packet and
  // is not counted. The mark follows the paired count until pairing has
  // taken that packet, and over the first cycles, while pairing has not yet
  // seen the switch.
  logic [COUNT_W-1:0] inflight_q;
  logic [COUNT_W-1:0] inflight_next;
  logic [COUNT_W-1:0] old_q;
  logic               counting_q;
  logic               old_low;
  logic [        7:0] mark_q;
  logic [        7:0] finals_made_q;
  logic [        7:0] finals_sent_q;
  logic [        1:0] waiting_q;
  logic               settled;
  logic [        7:0] finals_left;
  logic               done_now;

  assign inflight_next = inflight_q + COUNT_W'(entered_q) - COUNT_W'(finished_q);
  assign old_low = (old_q < COUNT_W'(finished_q));
  assign finals_left = mark_q - finals_sent_q;
  assign done_now = counting_q && settled && (old_q == '0) && (finals_left == '0 || finals_left[7]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_q        <= '0;
      finals_made_q <= '0;
      finals_sent_q <= '0;
      waiting_q     <= '0;
    end else begin
      finals_made_q <= finals_made;
      finals_sent_q <= finals_sent;
      waiting_q     <= {waiting_q[0], old_waiting};
      if (!settled || waiting_q != '0) mark_q <= finals_made_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
      old_q      <= '0;
      counting_q <= 1'b0;
    end else begin
      inflight_q <= inflight_next;
      if (switch_q[1]) begin
        old_q      <= inflight_next;
        counting_q <= 1'b1;
      end else begin
        old_q <= old_low ? '0 : old_q - COUNT_W'(finished_q);
        if (done_now) counting_q <= 1'b0;
      end
    end
  end

  // SWITCH STATE
  logic             active_q;
  logic             pending_q;
  logic [BANKS-1:0] loaded_q;
  logic             done_q;
  logic             forcing_q;
  logic [AGE_W-1:0] age_q;
  logic             aged_q;
  logic             force_q;
  logic             force_next;
  logic             release_q;

  assign force_next = forcing_q && aged_q && pending_q && !done_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      pending_q <= 1'b0;
      loaded_q  <= '0;
      done_q    <= 1'b0;
      forcing_q <= 1'b0;
      age_q     <= '0;
      aged_q    <= 1'b0;
      force_q   <= 1'b0;
      release_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (dcfg.switch_req && !pending_q) begin
        active_q            <= !active_q;
        pending_q           <= 1'b1;
        loaded_q[!active_q] <= 1'b1;
        age_q               <= '0;
        aged_q              <= 1'b0;
      end else if (pending_q && done_now) begin
        pending_q <= 1'b0;
        forcing_q <= 1'b0;
        done_q    <= 1'b1;
      end else if (pending_q) begin
        if (dcfg.force_req) forcing_q <= 1'b1;
        if (!aged_q) age_q <= age_q + 1'b1;
        if (age_q == AGE_W'(FORCE_DELAY - 3)) aged_q <= 1'b1;
      end
      force_q   <= force_next;
      release_q <= force_next && !force_q && old_seen_q;
    end
  end

  assign settled          = pending_q && (age_q >= AGE_W'(SETTLE));

  assign force_on         = force_q;
  assign release_req      = release_q;
  assign release_id       = old_id_q;
  assign dcfg.active      = active_q;
  assign dcfg.pending     = pending_q;
  assign dcfg.loaded      = loaded_q;
  assign dcfg.switch_done = done_q;

endmodule
