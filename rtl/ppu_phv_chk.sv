// Ordering and readback checks on the PHV output.
module ppu_phv_chk
  import ppu_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic     [     1:0] phv_valid,
    input logic     [ID_W-1:0] id0,
    input logic     [ID_W-1:0] id1,
    input logic     [     1:0] ptp,
    input logic     [     1:0] int_md,
    input logic                lane0_slot,
    input slot_op_e            lane0_op,
    input logic                rdbk_valid
);

  localparam logic [ID_W-1:0] HALF_RANGE = ID_W'(1) << (ID_W - 1);

  // Header queue discards leave gaps, so IDs only have to move forward
  // modulo 2^16, by less than half the range.
  function automatic logic ahead(input logic [ID_W-1:0] later, input logic [ID_W-1:0] earlier);
    logic [ID_W-1:0] step;

    step = later - earlier;
    return step != '0 && step < HALF_RANGE;
  endfunction

  // LAST ID SENT
  logic [ID_W-1:0] last_id;
  logic            last_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_known <= 1'b0;
    end else if (phv_valid[0]) begin
      last_known <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (phv_valid[1]) last_id <= id1;
    else if (phv_valid[0]) last_id <= id0;
  end

  // SLOT ORDER
  a_slot1_with_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n) phv_valid[1] |-> phv_valid[0]);

  a_ids_in_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) phv_valid[1] |-> ahead(id1, id0));

  a_ids_across_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) phv_valid[0] && last_known |-> ahead(
      id0, last_id
  ));

  // Match-action alone sets the PTP update and INT bits.
  for (genvar k = 0; k < 2; k++) begin : g_ptp
    a_ptp_clear :
    assert property (@(posedge clk) disable iff (!rst_n) phv_valid[k] |-> !ptp[k]);
    a_int_clear :
    assert property (@(posedge clk) disable iff (!rst_n) phv_valid[k] |-> !int_md[k]);
  end

  // READBACK
  logic readback_slot;

  assign readback_slot = lane0_slot && lane0_op == SLOT_READBACK;

  a_readback_on_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rdbk_valid |-> $past(readback_slot));

  // The sampled rst_n is tested again because disable iff sees the new value
  // at the last edge of a one-cycle reset, where the sampled values still
  // come from before the reset.
  a_readback_returned :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && readback_slot |=> rdbk_valid);

endmodule
