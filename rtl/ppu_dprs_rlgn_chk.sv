// Assertions on the realigner ports, bound into ppu_dprs_rlgn.
module ppu_dprs_rlgn_chk
  import ppu_pkg::*;
#(
    parameter int READ_SEGS   = RD_SEGS,
    parameter int EGRESS_SEGS = SEGS
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] hdr_valid,
    input hdr_rec_t [1:0] hdr_rec,
    input logic hdr_ready,
    input logic [READ_SEGS-1:0] pbr_valid,
    input logic [READ_SEGS-1:0] pbr_sop,
    input logic [READ_SEGS-1:0] pbr_eop,
    input logic [READ_SEGS-1:0][SEG_CNT_W-1:0] pbr_bytes,
    input logic [READ_SEGS-1:0] pbr_err,
    input logic [READ_SEGS-1:0][ID_W-1:0] pbr_tag,
    input logic [READ_SEGS-1:0] pbr_last,
    input logic [READ_SEGS*SEG_W-1:0] pbr_data,
    input logic pbr_ready,
    input logic [EGRESS_SEGS-1:0] tx_valid,
    input logic [EGRESS_SEGS-1:0] tx_sop,
    input logic [EGRESS_SEGS-1:0] tx_eop,
    input logic [EGRESS_SEGS-1:0][SEG_CNT_W-1:0] tx_bytes,
    input logic [EGRESS_SEGS-1:0] tx_err,
    input logic [EGRESS_SEGS-1:0][ID_W-1:0] tx_tag,
    input logic [EGRESS_SEGS-1:0] tx_discard,
    input logic [EGRESS_SEGS*SEG_W-1:0] tx_data,
    input logic tx_ready,
    input logic [EGRESS_SEGS*SEG_BYTES-1:0] tx_live,  // bytes that follow ts
    input logic [1:0] entered,
    input logic entered_bank,
    input logic force_on,
    input logic [2:0] finished,
    input logic [2:0] taken_ends  // packets finished by a copy taken on tx
);

  localparam int MIN_LEN = 60;

  logic hdr_fire;
  logic pbr_fire;
  logic tx_fire;

  assign hdr_fire = hdr_valid[0] && hdr_ready;
  assign pbr_fire = (|pbr_valid) && pbr_ready;
  assign tx_fire  = (|tx_valid) && tx_ready;

  // BEATS
  typedef struct packed {
    logic [READ_SEGS-1:0]                valid;
    logic [READ_SEGS-1:0]                sop;
    logic [READ_SEGS-1:0]                eop;
    logic [READ_SEGS-1:0][SEG_CNT_W-1:0] bytes;
    logic [READ_SEGS-1:0]                err;
    logic [READ_SEGS-1:0][ID_W-1:0]      tag;
    logic [READ_SEGS*SEG_W-1:0]          data;
  } pbr_beat_t;

  typedef struct packed {
    logic [EGRESS_SEGS-1:0]                valid;
    logic [EGRESS_SEGS-1:0]                sop;
    logic [EGRESS_SEGS-1:0]                eop;
    logic [EGRESS_SEGS-1:0][SEG_CNT_W-1:0] bytes;
    logic [EGRESS_SEGS-1:0]                err;
    logic [EGRESS_SEGS-1:0][ID_W-1:0]      tag;
    logic [EGRESS_SEGS*SEG_W-1:0]          data;
  } tx_beat_t;

  logic      hdr_held;
  logic      pbr_held;
  logic      tx_held;
  pbr_beat_t pbr_beat;
  tx_beat_t  tx_beat;
  tx_beat_t  tx_live_beat;

  assign hdr_held = hdr_valid[0] && !hdr_ready;
  assign pbr_held = (|pbr_valid) && !pbr_ready;
  assign tx_held  = (|tx_valid) && !tx_ready;
  assign pbr_beat = {pbr_valid, pbr_sop, pbr_eop, pbr_bytes, pbr_err, pbr_tag, pbr_data};
  assign tx_beat  = {tx_valid, tx_sop, tx_eop, tx_bytes, tx_err, tx_tag, tx_data};

  // The correctionField and checksum bytes of a PTP packet's SOP beat follow
  // the time until the take, the one exception to a held beat.
  always_comb begin
    tx_live_beat = '0;
    for (int j = 0; j < EGRESS_SEGS * SEG_BYTES; j++) tx_live_beat.data[8*j+:8] = {8{tx_live[j]}};
  end

  function automatic logic is_prefix(logic [15:0] valid);
    return ((valid & (valid + 16'd1)) == '0);
  endfunction

  // RESET
  // Checked from the second edge of reset on, once the outputs have been
  // reset. A sequence holds no register, so no start value can fire it.
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> (!hdr_ready && !pbr_ready && tx_valid == '0));

  // HANDSHAKES
  a_hdr_order :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid[1] |-> hdr_valid[0]);

  // A hold starts only in a cycle out of reset. After a reset of one cycle
  // the disable is already off when the last reset edge is evaluated, and
  // reset may drop a held beat.
  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && hdr_held |=> $stable({hdr_valid, hdr_rec}));

  // Fields that the egress register writes for a job. A PTP job writes its
  // 8-byte field whenever it is enabled, whatever field_en holds.
  function automatic logic [1:0] job_fields(ppu_pkg::ptp_job_t job);
    job_fields = 2'b00;
    if (job.en) begin
      if (job.kind == JOB_INT) begin
        if (job.field_en) job_fields[0] = 1'b1;
        if (job.lat_en) job_fields[1] = 1'b1;
      end else begin
        job_fields[0] = 1'b1;
      end
    end
  endfunction

  // The egress register patches only inside the new header region
  logic ptp_ok;

  always_comb begin
    ptp_ok = 1'b1;
    for (int i = 0; i < 2; i++) begin
      if (hdr_valid[i] && hdr_rec[i].ptp.en) begin
        automatic logic [1:0] fields = job_fields(hdr_rec[i].ptp);
        if (hdr_rec[i].ptp.miss) ptp_ok = 1'b0;
        if (fields == 2'b00) ptp_ok = 1'b0;
        if (fields[0] && 32'(hdr_rec[i].ptp.field_pos) + PTP_FIELD_OFF > 32'(hdr_rec[i].hlen_new))
          ptp_ok = 1'b0;
        if (fields[1] && 32'(hdr_rec[i].ptp.lat_pos) + INT_LAT_BYTES > 32'(hdr_rec[i].hlen_new))
          ptp_ok = 1'b0;
        if (hdr_rec[i].ptp.csum_en && 32'(hdr_rec[i].ptp.csum_pos) + 2 > 32'(hdr_rec[i].hlen_new))
          ptp_ok = 1'b0;
      end
    end
  end

  a_hdr_ptp :
  assert property (@(posedge clk) disable iff (!rst_n) ptp_ok);

  a_pbr_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) is_prefix(16'(pbr_valid)));

  a_pbr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pbr_held |=> $stable(pbr_beat));

  a_tx_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) is_prefix(16'(tx_valid)));

  // Case equality, because bytes outside the valid segments can hold
  // unknown store contents from reset, which stay the same while held.
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tx_held |=> (tx_beat & ~$past(
      tx_live_beat
  )) === ($past(
      tx_beat
  ) & ~$past(
      tx_live_beat
  )));

  a_tx_no_discard :
  assert property (@(posedge clk) disable iff (!rst_n) (tx_valid & tx_discard) == '0);

  // EGRESS FRAMING
  // Walks the segments of a taken beat in order. Every SOP must come outside
  // a packet and every other segment inside one.
  logic open_q;
  logic open_next;
  logic framing_ok;
  logic bytes_ok;

  always_comb begin
    open_next  = open_q;
    framing_ok = 1'b1;
    bytes_ok   = 1'b1;
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      if (tx_valid[s]) begin
        if (tx_sop[s]) begin
          if (open_next) framing_ok = 1'b0;
          if (tx_tag[s][ID_W-1:PORT_W] != '0) framing_ok = 1'b0;
          open_next = 1'b1;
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
      open_q <= 1'b0;
    end else if (tx_fire) begin
      open_q <= open_next;
    end
  end

  a_tx_framing :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fire |-> framing_ok);
  a_tx_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fire |-> bytes_ok);

  // PAIRING MODEL, ORDER AND BYTE CONSERVATION
  // Records and buffer offers are paired by ID with the resynchronisation
  // rule, and the kept pairs are the copies the egress must send, in order.
  // A marked record is discarded at the head. The n-th packet by last offers
  // has the bank of the n-th lane entry, every offer of it has that bank,
  // and a pair whose banks differ is discarded.
  //
  // The model pairs a record and its offer in the cycle the later of them
  // comes in, never after pairing does, and pairing sees a record a cycle
  // after it comes in. So pairing can discard an offer by force only in a
  // cycle that starts with no record left in the model, and only the
  // model's oldest offer or one behind offers it may have discarded
  // already. In every such cycle with force_on the next old offer is marked
  // exposed, one a cycle as pairing discards. The kept pair of an exposed
  // offer is optional, because pairing may have discarded the offer before
  // its record reached the pairing head. An offer of the new bank, one
  // whose record came in first and any offer outside a force are never
  // exposed, so their kept pairs must leave.
  //
  // Copies of one packet share its ID and its bytes. Once an exposed offer
  // that is not the packet's last is discarded, its record pairs with the
  // next offer of the packet and the last record is discarded. So from an
  // exposed earlier offer on, every kept pair of the packet is optional, and
  // the copy sent last may carry the packet's finish.
  class buf_pkt;
    int unsigned id;
    int unsigned len;
    bit          last_offer;  // the packet's last offer
    bit          done;  // EOP taken
    bit          err;
    byte         data               [$];
  endclass

  class kept_pkt;
    buf_pkt      buffer;
    int unsigned port;
    int unsigned hold;
    int unsigned hnew;
    byte         hdr     [$];
    bit          patched [$];  // header bytes of the time fields and checksum word
  endclass

  typedef struct packed {
    logic order;
    logic data;
    logic err;
    logic length;
    logic offset;
  } copy_fault_t;

  // A copy on the egress can be the oldest kept pair and, behind each
  // optional one, the next. Its faults are kept for each of them, and the
  // first that it matches whole is taken, the optional ones before it
  // skipped.
  class tx_copy;
    copy_fault_t fault[$];
  endclass

  typedef struct {
    int unsigned id;
    bit          keep;
    bit          mark;
    bit          bank;
    int unsigned port;
    int unsigned hold;
    int unsigned hnew;
    byte         hdr[$];
    bit          patched[$];
  } rec_t;

  rec_t        rec_fifo    [$];
  buf_pkt      buf_fifo    [$];
  bit          entry_fifo  [$];
  kept_pkt     kept_fifo   [$];
  bit          optional    [$];  // beside kept_fifo, from an exposed offer
  bit          moved       [$];  // beside kept_fifo, may carry its packet's finish
  int          exposed_q;  // exposed offers, the oldest of buf_fifo
  logic        shifted_q;  // pairs of this packet may be one offer late
  int unsigned shifted_id_q;
  buf_pkt      rd_open_q;
  tx_copy      tx_open_q;
  int unsigned tx_len_q;
  logic        order_ok;
  logic        conserve_ok;
  logic        data_ok;
  logic        err_ok;
  logic        offset_ok;
  logic        final_ok;
  longint      lasts_q;  // last offers read
  longint      dropped_q;  // last offers discarded by the model
  longint      finished_q;
  longint      taken_ends_q;

  always_ff @(posedge clk) begin
    order_ok    <= 1'b1;
    conserve_ok <= 1'b1;
    data_ok     <= 1'b1;
    err_ok      <= 1'b1;
    offset_ok   <= 1'b1;
    final_ok    <= 1'b1;
    if (!rst_n) begin
      lasts_q      <= 0;
      dropped_q    <= 0;
      finished_q   <= 0;
      taken_ends_q <= 0;
      rec_fifo.delete();
      buf_fifo.delete();
      entry_fifo.delete();
      kept_fifo.delete();
      optional.delete();
      moved.delete();
      exposed_q    <= 0;
      shifted_q    <= 1'b0;
      shifted_id_q <= 0;
      rd_open_q <= null;
      tx_open_q <= null;
      tx_len_q  <= 0;
    end else begin
      automatic buf_pkt rd_open = rd_open_q;
      automatic tx_copy tx_open = tx_open_q;
      automatic int unsigned tx_len = tx_len_q;
      automatic longint lasts = lasts_q;
      automatic longint dropped = dropped_q;
      automatic int exposed = exposed_q;
      automatic bit shifted = shifted_q;
      automatic int unsigned shifted_id = shifted_id_q;
      automatic int final_any = 0;  // copies taken that may finish their packet
      automatic longint undecided = 0;  // last offers that pairing may have discarded unseen
      automatic int final_ends = 0;
      automatic copy_fault_t report = '0;

      // Forced discards, from the records and offers of earlier cycles
      if (force_on && rec_fifo.size() == 0 && exposed < buf_fifo.size()) begin
        automatic int entry = 0;
        for (int k = 0; k < exposed; k++) if (buf_fifo[k].last_offer) entry++;
        if (entry < entry_fifo.size() && entry_fifo[entry] != entered_bank) exposed++;
      end

      // Records, buffer packets and lane entries in
      for (int k = 0; k < int'(entered); k++) entry_fifo.push_back(entered_bank);
      if (hdr_fire) begin
        for (int i = 0; i < 2; i++) begin
          if (hdr_valid[i]) begin
            automatic rec_t rec;
            rec.id   = 32'(hdr_rec[i].id);
            rec.keep = !hdr_rec[i].drop && (hdr_rec[i].err == DPE_NONE);
            rec.mark = hdr_rec[i].nooffer;
            rec.bank = hdr_rec[i].bank;
            rec.port = 32'(hdr_rec[i].egr_port);
            rec.hold = 32'(hdr_rec[i].hlen_old);
            rec.hnew = 32'(hdr_rec[i].hlen_new);
            for (int b = 0; b < int'(rec.hnew); b++) begin
              automatic int field_at = int'(hdr_rec[i].ptp.field_pos);
              automatic int lat_at = int'(hdr_rec[i].ptp.lat_pos);
              automatic int csum_at = int'(hdr_rec[i].ptp.csum_pos);
              automatic logic [1:0] fields = job_fields(hdr_rec[i].ptp);
              rec.hdr.push_back(hdr_rec[i].hdr[8*b+:8]);
              rec.patched.push_back(
                  fields[0] && b >= field_at && b < field_at + 8 ||
                  fields[1] && b >= lat_at && b < lat_at + INT_LAT_BYTES ||
                  hdr_rec[i].ptp.en && hdr_rec[i].ptp.csum_en && b >= csum_at && b < csum_at + 2);
            end
            rec_fifo.push_back(rec);
          end
        end
      end
      if (pbr_fire) begin
        for (int s = 0; s < READ_SEGS; s++) begin
          if (pbr_valid[s]) begin
            if (pbr_sop[s]) begin
              rd_open            = new();
              rd_open.id         = 32'(pbr_tag[s]);
              rd_open.last_offer = pbr_last[s];
              buf_fifo.push_back(rd_open);
              if (pbr_last[s]) lasts++;
            end
            if (rd_open != null) begin
              automatic int n = pbr_eop[s] ? int'(pbr_bytes[s]) : SEG_BYTES;
              for (int b = 0; b < n; b++) rd_open.data.push_back(pbr_data[s*SEG_W+8*b+:8]);
              rd_open.len += n;
              if (pbr_eop[s]) begin
                rd_open.done = 1'b1;
                rd_open.err  = pbr_err[s];
              end
            end
          end
        end
      end

      // Pairing
      forever begin
        automatic logic [ID_W-1:0] diff;
        automatic bit bank;
        if (rec_fifo.size() > 0 && rec_fifo[0].mark) begin
          void'(rec_fifo.pop_front());
          continue;
        end
        if (rec_fifo.size() == 0 || buf_fifo.size() == 0 || entry_fifo.size() == 0) break;
        diff = ID_W'(rec_fifo[0].id - buf_fifo[0].id);
        bank = entry_fifo[0];
        if (diff == '0) begin
          automatic bit late;
          if (exposed > 0 && !buf_fifo[0].last_offer) begin
            shifted    = 1'b1;
            shifted_id = buf_fifo[0].id;
          end
          late = shifted && shifted_id == buf_fifo[0].id;
          if (buf_fifo[0].last_offer) void'(entry_fifo.pop_front());
          if (rec_fifo[0].keep && rec_fifo[0].bank == bank) begin
            automatic kept_pkt kept = new();
            kept.buffer  = buf_fifo[0];
            kept.port    = rec_fifo[0].port;
            kept.hold    = rec_fifo[0].hold;
            kept.hnew    = rec_fifo[0].hnew;
            kept.hdr     = rec_fifo[0].hdr;
            kept.patched = rec_fifo[0].patched;
            kept_fifo.push_back(kept);
            optional.push_back(exposed > 0 || late);
            moved.push_back(late && !buf_fifo[0].last_offer);
          end else if (buf_fifo[0].last_offer) begin
            dropped++;
          end
          if (buf_fifo[0].last_offer) shifted = 1'b0;
          void'(rec_fifo.pop_front());
          void'(buf_fifo.pop_front());
          if (exposed > 0) exposed--;
        end else if (!diff[ID_W-1]) begin
          if (buf_fifo[0].last_offer) begin
            void'(entry_fifo.pop_front());
            dropped++;
            shifted = 1'b0;
          end
          void'(buf_fifo.pop_front());
          if (exposed > 0) exposed--;
        end else begin
          void'(rec_fifo.pop_front());
        end
      end

      // Every packet sent must be the next kept pair, or a later one past
      // optional pairs, carry its egress port and hold max(60, H' + L - H)
      // bytes: its new header region, its buffer bytes from H on and zero
      // padding. Faults are reported as they are seen while the copy can
      // be one pair only, and otherwise at its EOP.
      if (tx_fire) begin
        for (int s = 0; s < EGRESS_SEGS; s++) begin
          if (tx_valid[s]) begin
            automatic int n = tx_eop[s] ? int'(tx_bytes[s]) : SEG_BYTES;
            if (tx_sop[s]) begin
              tx_open = null;
              tx_len  = 0;
              if (kept_fifo.size() == 0) begin
                report.order = 1'b1;
              end else begin
                tx_open = new();
                foreach (kept_fifo[i]) begin
                  tx_open.fault.push_back('0);
                  if (!optional[i]) break;
                end
              end
            end
            if (tx_open != null) begin
              foreach (tx_open.fault[c]) begin
                automatic kept_pkt want = kept_fifo[c];
                automatic copy_fault_t fault = '0;
                if (tx_sop[s] && int'(tx_tag[s][PORT_W-1:0]) != want.port) fault.order = 1'b1;
                for (int b = 0; b < n; b++) begin
                  automatic int  at = int'(tx_len) + b;
                  automatic int  from = int'(want.hold) + at - int'(want.hnew);
                  automatic byte want_byte = 8'h00;
                  automatic bit  patched = 1'b0;
                  if (at < int'(want.hnew)) begin
                    want_byte = want.hdr[at];
                    patched   = want.patched[at];
                  end else if (from < want.buffer.data.size()) begin
                    want_byte = want.buffer.data[from];
                  end else if (!want.buffer.done) begin
                    fault.data = 1'b1;
                  end
                  if (!patched && tx_data[s*SEG_W+8*b+:8] != want_byte) fault.data = 1'b1;
                end
                if (tx_eop[s]) begin
                  automatic int sent = int'(tx_len) + n;
                  if (tx_err[s] != want.buffer.err) fault.err = 1'b1;
                  if (!want.buffer.done) begin
                    fault.length = 1'b1;
                  end else if (want.hold > want.buffer.len) begin
                    fault.offset = 1'b1;
                  end else begin
                    automatic int expect_len = int'(want.hnew) + int'(want.buffer.len) - int'(want.hold);
                    if (expect_len < MIN_LEN) expect_len = MIN_LEN;
                    if (sent != expect_len) fault.length = 1'b1;
                  end
                end
                tx_open.fault[c] |= fault;
                if (tx_open.fault.size() == 1) report |= fault;
              end
            end
            tx_len += n;
            if (tx_eop[s] && tx_open != null) begin
              automatic int pick = -1;
              foreach (tx_open.fault[c]) if (pick < 0 && tx_open.fault[c] == '0) pick = c;
              if (pick < 0) begin
                pick = 0;
                if (tx_open.fault.size() > 1) report |= tx_open.fault[0];
              end
              for (int c = 0; c < pick; c++) if (kept_fifo[c].buffer.last_offer) dropped++;
              if (moved[pick]) final_any++;
              else if (kept_fifo[pick].buffer.last_offer) final_ends++;
              for (int c = 0; c <= pick; c++) begin
                void'(kept_fifo.pop_front());
                void'(optional.pop_front());
                void'(moved.pop_front());
              end
              tx_open = null;
            end
          end
        end
      end

      if (report.order) order_ok <= 1'b0;
      if (report.data) data_ok <= 1'b0;
      if (report.err) err_ok <= 1'b0;
      if (report.length) conserve_ok <= 1'b0;
      if (report.offset) offset_ok <= 1'b0;
      exposed_q    <= exposed;
      shifted_q    <= shifted;
      shifted_id_q <= shifted_id;
      rd_open_q <= rd_open;
      tx_open_q <= tx_open;
      tx_len_q  <= tx_len;

      // A packet finishes once, at its last offer: by the take of the copy
      // from that offer or by the discard of that offer. The model discards
      // ahead of the unit, except exposed offers and optional pairs, which
      // the unit may have discarded already.
      for (int k = 0; k < exposed; k++) if (buf_fifo[k].last_offer) undecided++;
      foreach (kept_fifo[k]) if (optional[k] && kept_fifo[k].buffer.last_offer) undecided++;
      if (tx_ready && (int'(taken_ends) < final_ends || int'(taken_ends) > final_ends + final_any)) begin
        final_ok <= 1'b0;
      end
      if (finished_q + longint'(finished) > lasts) final_ok <= 1'b0;
      if (finished_q + longint'(finished) - taken_ends_q - longint'(taken_ends) > dropped + undecided) begin
        final_ok <= 1'b0;
      end
      lasts_q      <= lasts;
      dropped_q    <= dropped;
      finished_q   <= finished_q + longint'(finished);
      taken_ends_q <= taken_ends_q + longint'(taken_ends);
    end
  end

  a_tx_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) conserve_ok);
  a_tx_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_ok);
  a_tx_err :
  assert property (@(posedge clk) disable iff (!rst_n) err_ok);
  a_finish_once_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) final_ok);

  // The finishing copies counted as sent are those taken on tx, not those
  // held in the egress register. The bind leaves the count out, so it is
  // read here by name.
  logic [7:0] finals_sent;

  assign finals_sent = ppu_dprs_rlgn.finals_sent;

  a_finals_sent_taken :
  assert property (@(posedge clk) disable iff (!rst_n) finals_sent == 8'(taken_ends_q));

  // The parse never sets a payload offset past the window, so a record whose
  // offset passes the end of its buffer packet is stimulus outside the rules.
  a_offset_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) offset_ok);

endmodule
