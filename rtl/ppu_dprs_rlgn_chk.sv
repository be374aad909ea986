// Assertions on the realigner ports, bound into ppu_dprs_rlgn.
module ppu_dprs_rlgn_chk
  import ppu_pkg::*;
#(
  parameter int RD = RD_SEGS,
  parameter int EG = SEGS
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic [1:0]                  hdr_valid,
  input hdr_rec_t [1:0]              hdr_rec,
  input logic                        hdr_ready,
  input logic [RD-1:0]               pbr_valid,
  input logic [RD-1:0]               pbr_sop,
  input logic [RD-1:0]               pbr_eop,
  input logic [RD-1:0][SEG_CNT_W-1:0] pbr_bytes,
  input logic [RD-1:0]               pbr_err,
  input logic [RD-1:0][ID_W-1:0]     pbr_tag,
  input logic [RD*SEG_W-1:0]         pbr_data,
  input logic                        pbr_ready,
  input logic [EG-1:0]               tx_valid,
  input logic [EG-1:0]               tx_sop,
  input logic [EG-1:0]               tx_eop,
  input logic [EG-1:0][SEG_CNT_W-1:0] tx_bytes,
  input logic [EG-1:0]               tx_err,
  input logic [EG-1:0][ID_W-1:0]     tx_tag,
  input logic [EG-1:0]               tx_discard,
  input logic [EG*SEG_W-1:0]         tx_data,
  input logic [EG-1:0][ID_W-1:0]     tx_id,
  input logic                        tx_ready
);

  localparam int MIN_LEN = 60;

  logic hdr_fire;
  logic pbr_fire;
  logic tx_fire;
  logic in_reset_q;

  assign hdr_fire = hdr_valid[0] && hdr_ready;
  assign pbr_fire = (|pbr_valid) && pbr_ready;
  assign tx_fire  = (|tx_valid) && tx_ready;

  always_ff @(posedge clk) in_reset_q <= !rst_n;

  function automatic logic is_prefix(logic [15:0] valid);
    return ((valid & (valid + 16'd1)) == '0);
  endfunction

  // RESET
  a_reset_quiet: assert property (@(posedge clk)
    (!rst_n && in_reset_q) |-> (!hdr_ready && !pbr_ready && tx_valid == '0));

  // HANDSHAKES
  a_hdr_order: assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid[1] |-> hdr_valid[0]);

  a_hdr_hold: assert property (@(posedge clk) disable iff (!rst_n)
    (hdr_valid[0] && !hdr_ready) |=> ($stable(hdr_valid) && $stable(hdr_rec)));

  a_pbr_prefix: assert property (@(posedge clk) disable iff (!rst_n)
    is_prefix(16'(pbr_valid)));

  a_pbr_hold: assert property (@(posedge clk) disable iff (!rst_n)
    ((|pbr_valid) && !pbr_ready) |=> ($stable(pbr_valid) && $stable(pbr_sop) && $stable(pbr_eop) &&
                                      $stable(pbr_bytes) && $stable(pbr_err) && $stable(pbr_tag) &&
                                      $stable(pbr_data)));

  a_tx_prefix: assert property (@(posedge clk) disable iff (!rst_n)
    is_prefix(16'(tx_valid)));

  a_tx_hold: assert property (@(posedge clk) disable iff (!rst_n)
    ((|tx_valid) && !tx_ready) |=> ($stable(tx_valid) && $stable(tx_sop) && $stable(tx_eop) &&
                                    $stable(tx_bytes) && $stable(tx_err) && $stable(tx_tag) &&
                                    $stable(tx_data)));

  a_tx_no_discard: assert property (@(posedge clk) disable iff (!rst_n)
    (tx_valid & tx_discard) == '0);

  // EGRESS FRAMING AND ORDER
  // Walks the segments of a taken beat in order. Every SOP must come outside
  // a packet, every other segment inside one, and IDs must move forward.
  logic            open_q;
  logic            have_id_q;
  logic [ID_W-1:0] last_id_q;
  logic            open_next;
  logic            have_id_next;
  logic [ID_W-1:0] last_id_next;
  logic            framing_ok;
  logic            order_ok;
  logic            bytes_ok;

  always_comb begin
    open_next    = open_q;
    have_id_next = have_id_q;
    last_id_next = last_id_q;
    framing_ok   = 1'b1;
    order_ok     = 1'b1;
    bytes_ok     = 1'b1;
    for (int s = 0; s < EG; s++) begin
      if (tx_valid[s]) begin
        if (tx_sop[s]) begin
          automatic logic [ID_W-1:0] step = tx_id[s] - last_id_next;
          if (open_next) framing_ok = 1'b0;
          if (have_id_next && (step == '0 || step[ID_W-1])) order_ok = 1'b0;
          if (tx_tag[s][ID_W-1:PORT_W] != '0) framing_ok = 1'b0;
          have_id_next = 1'b1;
          last_id_next = tx_id[s];
          open_next    = 1'b1;
        end else if (!open_next) begin
          framing_ok = 1'b0;
        end
        if (tx_eop[s]) begin
          if (tx_bytes[s] == '0 || tx_bytes[s] > SEG_CNT_W'(SEG_BYTES)) bytes_ok = 1'b0;
          open_next = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      have_id_q <= 1'b0;
      last_id_q <= '0;
    end else if (tx_fire) begin
      open_q    <= open_next;
      have_id_q <= have_id_next;
      last_id_q <= last_id_next;
    end
  end

  a_tx_framing: assert property (@(posedge clk) disable iff (!rst_n) tx_fire |-> framing_ok);
  a_tx_order: assert property (@(posedge clk) disable iff (!rst_n) tx_fire |-> order_ok);
  a_tx_bytes: assert property (@(posedge clk) disable iff (!rst_n) tx_fire |-> bytes_ok);

  // BYTE CONSERVATION
  // Every packet sent holds max(60, H' + L - H) bytes, from its record and the
  // length of its buffer packet, both looked up by ID.
  int unsigned rec_hold [int unsigned];
  int unsigned rec_hnew [int unsigned];
  int unsigned buf_len [int unsigned];
  int unsigned rd_id;
  int unsigned rd_len;
  int unsigned tx_open_id;
  int unsigned tx_len;
  logic        conserve_ok;

  always_ff @(posedge clk) begin
    conserve_ok <= 1'b1;
    if (!rst_n) begin
      rec_hold.delete();
      rec_hnew.delete();
      buf_len.delete();
      rd_len <= 0;
      tx_len <= 0;
    end else begin
      automatic int unsigned len = rd_len;
      automatic int unsigned id = rd_id;
      automatic int unsigned out = tx_len;
      automatic int unsigned out_id = tx_open_id;
      if (hdr_fire) begin
        for (int i = 0; i < 2; i++) begin
          if (hdr_valid[i]) begin
            rec_hold[hdr_rec[i].id] = hdr_rec[i].hlen_old;
            rec_hnew[hdr_rec[i].id] = hdr_rec[i].hlen_new;
          end
        end
      end
      if (pbr_fire) begin
        for (int s = 0; s < RD; s++) begin
          if (pbr_valid[s]) begin
            if (pbr_sop[s]) begin
              id  = pbr_tag[s];
              len = 0;
            end
            len += pbr_eop[s] ? int'(pbr_bytes[s]) : SEG_BYTES;
            if (pbr_eop[s]) buf_len[id] = len;
          end
        end
        rd_id  <= id;
        rd_len <= len;
      end
      if (tx_fire) begin
        for (int s = 0; s < EG; s++) begin
          if (tx_valid[s]) begin
            if (tx_sop[s]) begin
              out_id = tx_id[s];
              out    = 0;
            end
            out += tx_eop[s] ? int'(tx_bytes[s]) : SEG_BYTES;
            if (tx_eop[s]) begin
              if (!rec_hold.exists(out_id) || !buf_len.exists(out_id)) begin
                conserve_ok <= 1'b0;
              end else begin
                automatic int want = int'(rec_hnew[out_id]) + int'(buf_len[out_id]) - int'(rec_hold[out_id]);
                if (want < MIN_LEN) want = MIN_LEN;
                if (int'(out) != want) conserve_ok <= 1'b0;
                rec_hold.delete(out_id);
                rec_hnew.delete(out_id);
                buf_len.delete(out_id);
              end
            end
          end
        end
        tx_open_id <= out_id;
        tx_len     <= out;
      end
    end
  end

  a_conserve: assert property (@(posedge clk) disable iff (!rst_n) conserve_ok);

endmodule
