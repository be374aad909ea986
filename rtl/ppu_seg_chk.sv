// Assertions on the receiver, bound into ppu_seg.
module ppu_seg_chk
  import ppu_pkg::*;
#(
    parameter int ROOM_W = $clog2(SEGS + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [  SEGS-1:0]                rx_valid,
    input logic [  SEGS-1:0]                rx_sop,
    input logic [  SEGS-1:0]                rx_eop,
    input logic [  SEGS-1:0][SEG_CNT_W-1:0] rx_bytes,
    input logic [  SEGS-1:0]                rx_err,
    input logic [ BUS_W-1:0]                rx_data,
    input logic                             rx_ready,
    input logic [  SEGS-1:0]                win_valid,
    input win_t [  SEGS-1:0]                win_win,
    input logic [ROOM_W-1:0]                win_room,
    input logic [  SEGS-1:0]                pbw_valid,
    input logic [  SEGS-1:0]                pbw_sop,
    input logic [  SEGS-1:0]                pbw_eop,
    input logic [  SEGS-1:0][SEG_CNT_W-1:0] pbw_bytes,
    input logic [  SEGS-1:0]                pbw_err,
    input logic [  SEGS-1:0][     ID_W-1:0] pbw_tag,
    input logic [  SEGS-1:0]                pbw_discard,
    input logic [ BUS_W-1:0]                pbw_data
);

  localparam int BUFFER_WRITE_DELAY = 4;
  localparam int SETTLED_W = $clog2(BUFFER_WRITE_DELAY + 1);

  // CYCLES SINCE RESET
  logic [SETTLED_W-1:0] settled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != SETTLED_W'(BUFFER_WRITE_DELAY)) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // EXPECTED IDS
  logic [ID_W-1:0] win_id_q;
  logic [ID_W-1:0] pbw_id_q;
  logic            win_ids_ok;
  logic            pbw_ids_ok;
  logic [ID_W-1:0] win_next;
  logic [ID_W-1:0] pbw_next;

  always_comb begin
    win_ids_ok = 1'b1;
    win_next   = win_id_q;
    for (int k = 0; k < SEGS; k++) begin
      if (win_valid[k]) begin
        if (win_win[k].meta.id != win_next) win_ids_ok = 1'b0;
        win_next = win_next + 1'b1;
      end
    end

    pbw_ids_ok = 1'b1;
    pbw_next   = pbw_id_q;
    for (int s = 0; s < SEGS; s++) begin
      if (pbw_valid[s] && pbw_sop[s]) begin
        if (pbw_tag[s] != pbw_next) pbw_ids_ok = 1'b0;
        pbw_next = pbw_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_id_q <= '0;
      pbw_id_q <= '0;
    end else begin
      win_id_q <= win_next;
      pbw_id_q <= pbw_next;
    end
  end

  // WINDOWS
  for (genvar k = 0; k < SEGS - 1; k++) begin : g_prefix
    a_win_prefix :
    assert property (@(posedge clk) disable iff (!rst_n) win_valid[k+1] |-> win_valid[k]);
  end

  for (genvar k = 0; k < SEGS; k++) begin : g_win
    a_wlen_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      win_valid[k] |-> win_win[k].meta.wlen != '0 && win_win[k].meta.wlen <= WLEN_W'(WIN_BYTES));

    a_trunc_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      win_valid[k] && win_win[k].meta.trunc |-> win_win[k].meta.wlen == WLEN_W'(WIN_BYTES));
  end

  a_win_ids :
  assert property (@(posedge clk) disable iff (!rst_n) win_ids_ok);

  a_room_range :
  assert property (@(posedge clk) win_room <= ROOM_W'(SEGS));

  a_rx_ready :
  assert property (@(posedge clk) rx_ready);

  // PACKET BUFFER COPY
  logic pbw_live;

  assign pbw_live = rst_n && settled_q == SETTLED_W'(BUFFER_WRITE_DELAY);

  a_pbw_data :
  assert property (@(posedge clk) pbw_live |-> pbw_data == $past(rx_data, BUFFER_WRITE_DELAY));

  a_pbw_eop :
  assert property (@(posedge clk) pbw_live |-> pbw_eop == $past(rx_eop, BUFFER_WRITE_DELAY));

  a_pbw_bytes :
  assert property (@(posedge clk) pbw_live |-> pbw_bytes == $past(rx_bytes, BUFFER_WRITE_DELAY));

  a_pbw_err :
  assert property (@(posedge clk) pbw_live |-> pbw_err == $past(rx_err, BUFFER_WRITE_DELAY));

  a_pbw_valid :
  assert property (@(posedge clk) pbw_live |-> (pbw_valid & ~$past(
      rx_valid, BUFFER_WRITE_DELAY
  )) == '0);

  a_pbw_sop :
  assert property (@(posedge clk) pbw_live |-> (pbw_sop & ~$past(
      rx_sop, BUFFER_WRITE_DELAY
  )) == '0);

  a_pbw_ids :
  assert property (@(posedge clk) disable iff (!rst_n) pbw_ids_ok);

  // The sampled rst_n is tested again because disable iff sees the new value
  // at the last edge of a one-cycle reset. There the valids read low, being
  // gated with rst_n, while the tags and discards are still those from before
  // the reset.
  for (genvar s = 0; s < SEGS; s++) begin : g_pbw
    a_tag_at_sop :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pbw_tag[s] != '0 |-> pbw_valid[s] && pbw_sop[s]);

    a_discard_at_eop :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pbw_discard[s] |-> pbw_valid[s] && pbw_eop[s]);
  end

  a_pbw_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> pbw_valid == '0);

endmodule
