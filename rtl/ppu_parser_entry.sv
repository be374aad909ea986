// Start entries of both banks and the lane entry in front of the first stage.
module ppu_parser_entry
  import ppu_pkg::*;
  import ppu_lane_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           ppu_lane_if.dst             lanes,
    output lane_in_t       [LANES-1:0] win,    // c0 of the first stage
    output rec_t           [LANES-1:0] rec,    // c0
    output kctl_t          [LANES-1:0] kctl    // c1
);

  // START ENTRIES
  start_t   [BANKS-1:0] start_q;
  slot_t                entry_slot;
  lane_in_t             entry_lane0;
  kctl_t    [LANES-1:0] entry_kctl;

  assign entry_slot = slot_t'(lanes.lane[0].data[SLOT_W-1:0]);

  // The start entry changes between two lane entries, so every packet takes
  // all of it from one side of the commit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (lanes.lane[0].slot && entry_slot.op == SLOT_COMMIT &&
                 entry_slot.tbl == TBL_START) begin
      start_q[entry_slot.bank] <= entry_slot.start;
    end
  end

  // READBACK
  always_comb begin
    slot_t fill_slot;
    entry_lane0     = lanes.lane[0];
    fill_slot       = entry_slot;
    fill_slot.start = start_q[entry_slot.bank];
    if (entry_lane0.slot && entry_slot.op == SLOT_READBACK && entry_slot.tbl == TBL_START) begin
      entry_lane0.data[SLOT_W-1:0] = fill_slot;
    end
  end

  // LANE ENTRY
  always_ff @(posedge clk) begin
    win[0] <= entry_lane0;
    win[1] <= lanes.lane[1];
    for (int lane = 0; lane < LANES; lane++) begin
      rec[lane]             <= '0;
      rec[lane].parse.state <= start_q[lanes.lane[lane].bank].state;
      entry_kctl[lane]      <= start_q[lanes.lane[lane].bank].kctl;
    end
    kctl <= entry_kctl;
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        {win[lane].slot, win[lane].pkt} <= 2'b00;
      end
    end
  end

endmodule
