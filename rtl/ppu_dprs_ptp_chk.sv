// Assertions on the PTP egress register, bound into ppu_dprs_ptp.
module ppu_dprs_ptp_chk #(
    parameter int SEGMENTS = 4,
    parameter int SEGMENT_BYTES = 64,
    parameter int PORT_W = 8,
    localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1),
    localparam int BEAT_BYTES = SEGMENTS * SEGMENT_BYTES,
    localparam int COUNT_W = $clog2(SEGMENTS + 1)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [    SEGMENTS-1:0]                   in_valid,
    input logic                                      in_ready,
    input logic [    SEGMENTS-1:0]                   tx_valid,
    input logic [    SEGMENTS-1:0]                   tx_sop,
    input logic [    SEGMENTS-1:0]                   tx_eop,
    input logic [    SEGMENTS-1:0][BYTE_COUNT_W-1:0] tx_bytes,
    input logic [    SEGMENTS-1:0]                   tx_err,
    input logic [    SEGMENTS-1:0][      PORT_W-1:0] tx_port,
    input logic [BEAT_BYTES*8-1:0]                   tx_data,
    input logic                                      tx_ready,
    input logic [  BEAT_BYTES-1:0]                   tx_live,
    input logic [    SEGMENTS-1:0]                   stamp,
    input logic [     COUNT_W-1:0]                   ptp_missed,
    input logic [     COUNT_W-1:0]                   int_missed
);

  logic                    held;
  logic [BEAT_BYTES*8-1:0] live_bits;
  logic [  BEAT_BYTES-1:0] valid_bytes;

  assign held = (|tx_valid) && !tx_ready;

  always_comb begin
    for (int j = 0; j < BEAT_BYTES; j++) begin
      live_bits[8*j+:8] = {8{tx_live[j]}};
      valid_bytes[j]    = tx_valid[j/SEGMENT_BYTES];
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> tx_valid == '0);

  // HANDSHAKE
  a_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tx_valid & (tx_valid + SEGMENTS'(1))) == '0);

  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (!(|tx_valid) || tx_ready));

  // The sampled rst_n is tested again because disable iff sees the new value
  // at the last edge of a one-cycle reset, where the sampled values still
  // come from before the reset.
  a_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && in_ready && (|in_valid) |=> tx_valid == $past(
      in_valid
  ));

  // A held beat changes only in the bytes that follow the time
  a_hold_framing :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && held |=> $stable(
      {tx_valid, tx_sop, tx_eop, tx_bytes, tx_err, tx_port, tx_live}
  ));

  // Case equality, because bytes outside the valid segments can hold
  // unknown store contents from reset, which stay the same while held.
  a_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && held |=> (tx_data & ~$past(
      live_bits
  )) === ($past(
      tx_data
  ) & ~$past(
      live_bits
  )));

  // PATCH BYTES
  a_live_with_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|tx_live) |-> (|(tx_valid & tx_sop & stamp)));

  a_stamp_at_sop :
  assert property (@(posedge clk) disable iff (!rst_n) (stamp & ~(tx_valid & tx_sop)) == '0);

  a_live_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (tx_live & ~valid_bytes) == '0);

  // PTP_MISSED AND INT_MISSED
  a_missed_take :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ptp_missed) <= (tx_ready ? $countones(
      tx_valid & tx_sop
  ) : 0));

  a_int_missed_take :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(int_missed) <= (tx_ready ? $countones(
      tx_valid & tx_sop
  ) : 0));

endmodule
