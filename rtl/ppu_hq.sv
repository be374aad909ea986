// Header queue and in-order dispatcher into the two parse lanes.
module ppu_hq
  import ppu_pkg::*;
#(
    parameter int DEPTH = HQ_DEPTH  // lowered only for formal proofs
) (
    input logic           clk,
    input logic           rst_n,
          ppu_win_if.dst  win,
          ppu_slot_if.hq  slot,
          ppu_dcfg_if.hq  dcfg,
          ppu_lane_if.src lanes,
          ppu_evt_if.hq   evt
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int WRITE_W = $clog2(SEGS + 1);
  localparam int LANES = 2;  // fed in lockstep
  localparam int SEND_W = $clog2(LANES + 1);

  // QUEUE STATE
  win_t               entry_q [DEPTH];
  logic [  PTR_W-1:0] head_q;
  logic [  PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;

  function automatic logic [PTR_W-1:0] wrap_add(logic [PTR_W-1:0] ptr, int step);
    int sum;
    sum = int'(ptr) + step;
    if (sum >= DEPTH) sum -= DEPTH;
    return PTR_W'(sum);
  endfunction

  // ROOM AND WRITES
  logic [COUNT_W-1:0] free;
  logic [WRITE_W-1:0] room;
  logic [WRITE_W-1:0] offered;
  logic [WRITE_W-1:0] writes;

  always_comb begin
    free = COUNT_W'(DEPTH) - count_q;
    if (!rst_n) begin
      room = '0;
    end else if (free > COUNT_W'(SEGS)) begin
      room = WRITE_W'(SEGS);
    end else begin
      room = WRITE_W'(free);
    end
    offered = WRITE_W'($countones(win.valid));
    writes  = (offered < room) ? offered : room;
  end

  assign win.room = room;

  // Entry e takes the window whose offset from the tail equals its own.
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int k = 0; k < SEGS; k++) begin
        if (k < int'(writes) && wrap_add(tail_q, k) == PTR_W'(e)) begin
          entry_q[e] <= win.win[k];
        end
      end
    end
  end

  // DISPATCH
  logic              take_slot;
  logic [SEND_W-1:0] sends;
  logic [ PTR_W-1:0] second;

  assign take_slot  = slot.req & rst_n;
  assign slot.issue = take_slot;
  assign second     = wrap_add(head_q, 1);

  always_comb begin
    if (take_slot) begin
      sends = '0;
    end else if (count_q >= COUNT_W'(LANES)) begin
      sends = SEND_W'(LANES);
    end else begin
      sends = SEND_W'(count_q);
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= wrap_add(head_q, int'(sends));
      tail_q  <= wrap_add(tail_q, int'(writes));
      count_q <= count_q + COUNT_W'(writes) - COUNT_W'(sends);
    end
  end

  // ACTIVE BANK
  // The register port sends a switch only while none is pending, so the
  // flop toggles in step with the deparser's active bank.
  logic bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
    end else if (dcfg.switch_req) begin
      bank_q <= !bank_q;
    end
  end

  // LANE ENTRY
  lane_in_t [LANES-1:0] lane_q;
  lane_in_t [LANES-1:0] lane_next;

  always_comb begin
    lane_next = '0;
    if (take_slot) begin
      for (int k = 0; k < LANES; k++) begin
        lane_next[k].data[SLOT_W-1:0] = slot.slot;
        lane_next[k].slot             = 1'b1;
      end
    end else begin
      if (sends != '0) begin
        lane_next[0].data = entry_q[head_q].data;
        lane_next[0].meta = entry_q[head_q].meta;
        lane_next[0].pkt  = 1'b1;
        lane_next[0].bank = bank_q;
      end
      if (sends == SEND_W'(LANES)) begin
        lane_next[1].data = entry_q[second].data;
        lane_next[1].meta = entry_q[second].meta;
        lane_next[1].pkt  = 1'b1;
        lane_next[1].bank = bank_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      if (!rst_n) begin
        lane_q[k].pkt  <= 1'b0;
        lane_q[k].slot <= 1'b0;
      end else begin
        lane_q[k].pkt  <= lane_next[k].pkt;
        lane_q[k].slot <= lane_next[k].slot;
      end
      lane_q[k].data <= lane_next[k].data;
      lane_q[k].meta <= lane_next[k].meta;
      lane_q[k].bank <= lane_next[k].bank;
    end
  end

  assign lanes.lane = lane_q;

  // OVERFLOW EVENTS
  logic [CNT_INC_W-1:0] refused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else begin
      refused_q <= offered - writes;
    end
  end

  assign evt.hq_overflow = refused_q;

endmodule
