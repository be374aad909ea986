// Formal harness for the header queue with one watched window.
module hq_formal
  import ppu_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic  [SEGS-1:0]            valid_in,
    input logic  [SEGS-1:0][ ID_W-1:0] id_in,
    input logic  [SEGS-1:0][WIN_W-1:0] data_in,
    input logic                        slot_req_in,
    input logic                        switch_req_in,
    input slot_t                       slot_in,
    input logic                        watch_in,
    input logic  [     1:0]            watch_pick
);

  localparam int LANES = 2;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int ROOM_W = $clog2(SEGS + 1);
  localparam int HELD_W = $clog2(DEPTH + LANES + 1) + 1;
  localparam int WAIT_W = $clog2(DEPTH + 4) + 1;
  // Counted from the cycle after its write to the cycle before it shows on
  // a lane, slot cycles left out, a window waits one cycle for every two
  // windows ahead of it and one in the lane register.
  localparam int WAIT_BOUND = DEPTH / 2;

  // DESIGN
  ppu_win_if windows ();
  ppu_slot_if slots ();
  ppu_lane_if lanes ();
  ppu_evt_if events ();
  ppu_dcfg_if dcfg ();

  always_comb begin
    windows.valid = valid_in;
    for (int k = 0; k < SEGS; k++) begin
      windows.win[k]         = '0;
      windows.win[k].data    = data_in[k];
      windows.win[k].meta.id = id_in[k];
    end
    slots.req = slot_req_in;
    slots.slot = slot_in;
    dcfg.switch_req = switch_req_in;
  end

  ppu_hq #(
      .DEPTH(DEPTH)
  ) u_hq (
      .clk  (clk),
      .rst_n(rst_n),
      .win  (windows.dst),
      .slot (slots.hq),
      .dcfg (dcfg.hq),
      .lanes(lanes.src),
      .evt  (events.hq)
  );

  // INPUT RULES
  // Windows arrive packed from index 0, in packet order.
  always_comb begin
    assume ((valid_in & (valid_in + SEGS'(1))) == '0);
  end

  // SCOREBOARD
  logic               live_q = 1'b0;  // a reset has been seen
  logic  [ROOM_W-1:0] offered;
  logic  [ROOM_W-1:0] accepted;
  logic  [ LANES-1:0] seen;
  logic  [HELD_W-1:0] seen_n;
  logic  [HELD_W-1:0] held_q;  // accepted and not yet on a lane
  logic  [HELD_W-1:0] queued;
  logic  [ROOM_W-1:0] room_exp;
  logic  [ROOM_W-1:0] refused_q;
  logic               issued_q;
  slot_t              slot_q;
  logic               prog_one_q;
  logic               prog_two_q;
  logic               bank_q;  // bank of this cycle's dispatch
  logic               lane_bank_q;  // bank of the windows on the lanes

  always_comb begin
    offered  = ROOM_W'($countones(valid_in));
    accepted = (offered < windows.room) ? offered : windows.room;
    for (int k = 0; k < LANES; k++) seen[k] = lanes.lane[k].pkt;
    seen_n = HELD_W'(seen[0]) + HELD_W'(seen[1]);
    queued = held_q - seen_n;
    if (!rst_n) begin
      room_exp = '0;
    end else if (HELD_W'(DEPTH) - queued >= HELD_W'(SEGS)) begin
      room_exp = ROOM_W'(SEGS);
    end else begin
      room_exp = ROOM_W'(HELD_W'(DEPTH) - queued);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= '0;
      refused_q   <= '0;
      issued_q    <= 1'b0;
      prog_one_q  <= 1'b0;
      prog_two_q  <= 1'b0;
      bank_q      <= 1'b0;
      lane_bank_q <= 1'b0;
    end else begin
      bank_q      <= bank_q ^ switch_req_in;
      lane_bank_q <= bank_q;
      held_q      <= queued + HELD_W'(accepted);
      refused_q   <= offered - accepted;
      issued_q    <= slot_req_in;
      prog_one_q  <= !slot_req_in && queued != '0;
      prog_two_q  <= !slot_req_in && queued >= HELD_W'(LANES);
    end
    slot_q <= slot_in;
  end

  // WATCHED WINDOW
  // One accepted window, picked freely, is followed to the lanes. It must
  // leave at the position of its arrival with its own tag.
  logic              watch_take;
  logic              armed_q;
  logic [  ID_W-1:0] watch_id_q;
  logic [HELD_W-1:0] ahead_q;
  logic [WAIT_W-1:0] wait_q;
  logic              slot_met_q;  // a slot was issued while it waited
  logic              watch_out;
  logic [  ID_W-1:0] watch_seen_id;

  always_comb begin
    watch_take    = watch_in && !armed_q && (ROOM_W'(watch_pick) < accepted);
    watch_out     = armed_q && (ahead_q < seen_n);
    watch_seen_id = (ahead_q == '0) ? lanes.lane[0].meta.id : lanes.lane[1].meta.id;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (watch_take) begin
      armed_q    <= 1'b1;
      watch_id_q <= id_in[watch_pick];
      ahead_q    <= queued + HELD_W'(watch_pick);
      wait_q     <= '0;
      slot_met_q <= 1'b0;
    end else if (armed_q) begin
      if (watch_out) armed_q <= 1'b0;
      ahead_q <= ahead_q - seen_n;
      wait_q  <= wait_q + WAIT_W'(!slots.issue);
      if (slots.issue) slot_met_q <= 1'b1;
    end
  end

  // PROPERTIES
  logic check;

  assign check = live_q && rst_n;

  always_comb begin
    if (check) begin
`ifdef HQ_COVER
      c_watch_lane1 : cover (watch_out && ahead_q == HELD_W'(1) && wait_q == WAIT_W'(WAIT_BOUND));
      c_full : cover (u_hq.count_q == COUNT_W'(DEPTH) && events.hq_overflow != '0);
      c_slot_delay : cover (watch_out && slot_met_q && wait_q == WAIT_W'(WAIT_BOUND));
`elsif HQ_SLOT_DATA
      a_slot_lane0 : assert (!issued_q || lanes.lane[0].data[SLOT_W-1:0] == slot_q);
      a_slot_lane1 : assert (!issued_q || lanes.lane[1].data[SLOT_W-1:0] == slot_q);
`else
      a_no_dup : assert (seen_n <= held_q);
      a_count : assert (HELD_W'(u_hq.count_q) == queued);
      a_not_over_full : assert (u_hq.count_q <= COUNT_W'(DEPTH));
      a_room : assert (windows.room == room_exp);
      a_lane1_with_lane0 : assert (!seen[1] || seen[0]);
      a_watch_order : assert (!watch_out || watch_seen_id == watch_id_q);
      a_watch_wait : assert (!armed_q || wait_q <= WAIT_W'(WAIT_BOUND));
      a_refusals_counted : assert (events.hq_overflow == 3'(refused_q));
      a_issue : assert (slots.issue == slot_req_in);
      a_slot_both : assert (issued_q == lanes.lane[0].slot && issued_q == lanes.lane[1].slot);
      a_slot_no_packet : assert (!issued_q || seen == '0);
      a_progress : assert (!prog_one_q || seen[0]);
      a_progress_two : assert (!prog_two_q || seen[1]);
      a_bank_lane0 : assert (!seen[0] || lanes.lane[0].bank == lane_bank_q);
      a_bank_lane1 : assert (!seen[1] || lanes.lane[1].bank == lane_bank_q);
`endif
    end
  end

endmodule
