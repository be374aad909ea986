// Assertions on the packet buffer commands and the marks of the returns.
module ppu_dprs_cmd_chk #(
    parameter int PACKET_ID_W = 16,
    parameter int COUNT_W = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [            1:0]                  rtn_valid,
    input logic                                    rtn_ready,
    input logic [            1:0][PACKET_ID_W-1:0] rtn_id,
    input logic [            1:0][    COUNT_W-1:0] rtn_copies,
    input logic                                    rtn_hold,
    input logic [            1:0]                  rtn_mark,
    input logic                                    release_req,
    input logic [PACKET_ID_W-1:0]                  release_id,
    input logic [            1:0]                  pbc_valid,
    input logic [            1:0]                  pbc_op,
    input logic [            1:0][PACKET_ID_W-1:0] pbc_id,
    input logic [            1:0][    COUNT_W-1:0] pbc_copies
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int GROUP_W = COUNT_W + 1;

  function automatic logic newer(logic [PACKET_ID_W-1:0] id, logic [PACKET_ID_W-1:0] base);
    logic [PACKET_ID_W-1:0] distance;
    distance = id - base;
    return (distance != '0) && (distance < PACKET_ID_W'(2 ** (PACKET_ID_W - 1)));
  endfunction

  logic [1:0] accepted;
  logic [1:0] release_sent;
  logic [1:0] read_sent;

  assign accepted     = (rtn_ready && rtn_valid[0]) ? {rtn_valid[1], 1'b1} : 2'b00;
  assign release_sent = pbc_valid & pbc_op;
  assign read_sent    = pbc_valid & ~pbc_op;

  // PORT RULES
  a_quiet_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> pbc_valid == '0);

  a_slot_order :
  assert property (pbc_valid[1] |-> pbc_valid[0]);

  a_return_order :
  assert property (rtn_valid[1] |-> rtn_valid[0]);

  a_hold_closes :
  assert property (rtn_hold |-> !(rtn_ready && rtn_valid[0]));

  a_release_alone :
  assert property (release_sent[0] |-> !pbc_valid[1]);

  a_release_slot :
  assert property (!release_sent[1]);

  a_release_named :
  assert property (release_sent[0] |-> $past(
      release_req, 2
  ) && pbc_id[0] == $past(
      release_id, 2
  ) && pbc_copies[0] == '0);

  a_release_held :
  assert property (release_sent[0] |-> $past(rtn_hold));

  // The sampled rst_n is tested again because disable iff sees the new value
  // at the last edge of a one-cycle reset, where the sampled values still
  // come from before the reset.
  a_hold_then_release :
  assert property (rst_n && rtn_hold |=> release_sent[0]);

  a_release_request_once :
  assert property (release_req |=> !release_req);

  // READS ONLY FOR NEWER IDS
  // Every read command names an ID newer than the read command before it,
  // so no packet is named twice.
  logic                   sent_valid_q;
  logic [PACKET_ID_W-1:0] sent_id_q;
  logic [            1:0] sent_newer;

  always_comb begin
    logic                   seen;
    logic [PACKET_ID_W-1:0] last;
    seen       = sent_valid_q;
    last       = sent_id_q;
    sent_newer = '0;
    for (int k = 0; k < 2; k++) begin
      if (read_sent[k]) begin
        sent_newer[k] = !seen || newer(pbc_id[k], last);
        seen          = 1'b1;
        last          = pbc_id[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid_q <= 1'b0;
      sent_id_q    <= '0;
    end else if (read_sent[1]) begin
      sent_valid_q <= 1'b1;
      sent_id_q    <= pbc_id[1];
    end else if (read_sent[0]) begin
      sent_valid_q <= 1'b1;
      sent_id_q    <= pbc_id[0];
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_newer
    a_read_newer :
    assert property (read_sent[k] |-> sent_newer[k]);
  end

  // REFERENCE OF THE KEPT COMMAND
  // The kept command holds its count N and the returns k seen with its ID.
  // The returns of a cycle are taken one at a time in slot order, after a
  // release seen on the command port in that cycle.
  logic                   kept_valid_q;
  logic [PACKET_ID_W-1:0] kept_id_q;
  logic [    GROUP_W-1:0] kept_count_q;
  logic [    GROUP_W-1:0] kept_seen_q;
  logic                   kept_valid_d;
  logic [PACKET_ID_W-1:0] kept_id_d;
  logic [    GROUP_W-1:0] kept_count_d;
  logic [    GROUP_W-1:0] kept_seen_d;
  logic [            1:0] want_mark;
  logic [            1:0] want_read;

  always_comb begin
    kept_valid_d = kept_valid_q;
    kept_id_d    = kept_id_q;
    kept_count_d = kept_count_q;
    kept_seen_d  = kept_seen_q;
    want_mark    = '0;
    want_read    = '0;

    if (release_sent[0] && (!kept_valid_d || newer(pbc_id[0], kept_id_d))) begin
      kept_valid_d = 1'b1;
      kept_id_d    = pbc_id[0];
      kept_count_d = '0;
      kept_seen_d  = '0;
    end

    for (int k = 0; k < 2; k++) begin
      if (accepted[k]) begin
        if (!kept_valid_d || newer(rtn_id[k], kept_id_d)) begin
          want_read[k] = 1'b1;
          kept_valid_d = 1'b1;
          kept_id_d    = rtn_id[k];
          kept_count_d = GROUP_W'(rtn_copies[k]) + 1'b1;
          kept_seen_d  = GROUP_W'(1);
        end else if (rtn_id[k] == kept_id_d && kept_seen_d < kept_count_d) begin
          kept_seen_d = kept_seen_d + 1'b1;
        end else begin
          want_mark[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_valid_q <= 1'b0;
      kept_id_q    <= '0;
      kept_count_q <= '0;
      kept_seen_q  <= '0;
    end else begin
      kept_valid_q <= kept_valid_d;
      kept_id_q    <= kept_id_d;
      kept_count_q <= kept_count_d;
      kept_seen_q  <= kept_seen_d;
    end
  end

  // The commands and marks wanted in the next cycle, reads packed from slot 0
  logic [1:0]                  want_mark_q;
  logic [1:0]                  want_valid_q;
  logic [1:0][PACKET_ID_W-1:0] want_id_q;
  logic [1:0][    COUNT_W-1:0] want_copies_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want_mark_q   <= '0;
      want_valid_q  <= '0;
      want_id_q     <= '0;
      want_copies_q <= '0;
    end else begin
      want_mark_q   <= want_mark;
      want_valid_q  <= {&want_read, |want_read};
      want_id_q     <= want_read[0] ? rtn_id : {rtn_id[0], rtn_id[1]};
      want_copies_q <= want_read[0] ? rtn_copies : {rtn_copies[0], rtn_copies[1]};
    end
  end

  a_marks :
  assert property (rtn_mark == want_mark_q);

  a_read_commands :
  assert property (read_sent == want_valid_q);

  for (genvar k = 0; k < 2; k++) begin : g_read
    a_read_fields :
    assert property (read_sent[k] |-> pbc_id[k] == want_id_q[k] && pbc_copies[k] == want_copies_q[k]);
  end

endmodule
