// Formal harness for the realigner core at two read and two egress segments.
module rlgn_formal
  import ppu_pkg::*;
#(
    parameter int READ_SEGS = 2,
    parameter int EGRESS_SEGS = 2,
    parameter int SEGMENT_BYTES = 8,
    parameter int HEADER_BYTES = 16,
    parameter int OFFSET_W = 5,
    parameter int HEADER_LEN_W = 5,
    parameter int MIN_BYTES = 6,
    parameter int PAIRS = 2,
    parameter int RECORDS = 4,
    parameter int STORE = 8,
    parameter int JOBS = 4,
    parameter int SEQUENCE_W = 8,
    parameter int PACKET_SEGS = 4,  // longest buffer packet in segments
    localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1),
    localparam int LEN_W = $clog2((PACKET_SEGS + 2) * SEGMENT_BYTES + HEADER_BYTES) + 1,
    parameter int TAG_W = 4  // a run carries up to 2 ** TAG_W - 1 packets
) (
    input logic clk,
    input logic rst_n,

    input logic [                READ_SEGS-1:0]                   pbr_valid,
    input logic [                READ_SEGS-1:0]                   pbr_sop,
    input logic [                READ_SEGS-1:0]                   pbr_eop,
    input logic [                READ_SEGS-1:0][BYTE_COUNT_W-1:0] pbr_bytes,
    input logic [                READ_SEGS-1:0]                   pbr_err,
    input logic [READ_SEGS*SEGMENT_BYTES*8-1:0]                   pbr_data_in,

    input logic [1:0]                     rec_valid,
    input logic [1:0][        PORT_W-1:0] rec_port,
    input logic [1:0]                     rec_drop,
    input logic [1:0]                     rec_err,
    input logic [1:0]                     rec_bank,
    input logic [1:0][      OFFSET_W-1:0] rec_hlen_old,
    input logic [1:0][  HEADER_LEN_W-1:0] rec_hlen_new,
    input logic [1:0][HEADER_BYTES*8-1:0] rec_hdr_in,

    input logic tx_ready,

    // Free choices held for the whole run: the watched packet, one of its
    // buffer bytes and one byte of its new header region
    input logic [TAG_W-1:0] watch_tag,
    input logic [LEN_W-1:0] watch_offset,
    input logic [LEN_W-1:0] watch_header
);

  localparam int EGRESS_COUNT_W = $clog2(EGRESS_SEGS + 1);
  localparam int FINISH_W = $clog2(EGRESS_SEGS + PAIRS + 1);
  localparam int PACKET_BYTES = PACKET_SEGS * SEGMENT_BYTES;
  localparam int TAGS = 2 ** TAG_W;
  localparam int SEGMENT_W = SEGMENT_BYTES * 8;


  // DESIGN
  // Only the watched bytes carry data, every other byte is zero. The
  // realigner never looks at data, so one free byte that must turn up once,
  // in its place, stands for them all.
  logic [READ_SEGS*SEGMENT_BYTES*8-1:0]                     pbr_data;
  logic [                          1:0][HEADER_BYTES*8-1:0] rec_hdr;
  logic [                READ_SEGS-1:0][          ID_W-1:0] pbr_id;
  logic                                                     pbr_ready;
  logic [                          1:0][          ID_W-1:0] rec_id;
  logic                                                     rec_ready;
  logic [              EGRESS_SEGS-1:0]                     tx_valid;
  logic [              EGRESS_SEGS-1:0]                     tx_sop;
  logic [              EGRESS_SEGS-1:0]                     tx_eop;
  logic [              EGRESS_SEGS-1:0][  BYTE_COUNT_W-1:0] tx_bytes;
  logic [              EGRESS_SEGS-1:0]                     tx_err;
  logic [              EGRESS_SEGS-1:0][        PORT_W-1:0] tx_port;
  logic [    EGRESS_SEGS*SEGMENT_W-1:0]                     tx_data;
  logic [           EGRESS_COUNT_W-1:0]                     pkts_out;
  logic                                                     mismatch;
  logic [                 FINISH_W-1:0]                     finished;
  logic [                          7:0]                     finals_made;
  logic [                          7:0]                     finals_sent;
  logic                                                     old_waiting;
  logic [        $clog2(PAIRS + 1)-1:0]                     drops;
  logic [        $clog2(PAIRS + 1)-1:0]                     dp_err;

  // Unicast traffic: every offer is its packet's last and no record is
  // marked. The pairing proofs cover copies and marks.
  ppu_dprs_rlgn_core #(
      .READ_SEGS    (READ_SEGS),
      .EGRESS_SEGS  (EGRESS_SEGS),
      .SEGMENT_BYTES(SEGMENT_BYTES),
      .HEADER_BYTES (HEADER_BYTES),
      .OFFSET_W     (OFFSET_W),
      .HEADER_LEN_W (HEADER_LEN_W),
      .MIN_BYTES    (MIN_BYTES),
      .PAIRS        (PAIRS),
      .RECORDS      (RECORDS),
      .STORE        (STORE),
      .JOBS         (JOBS),
      .SEQUENCE_W   (SEQUENCE_W),
      .COUNT_W      (5)
  ) u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .pbr_valid   (pbr_valid),
      .pbr_sop     (pbr_sop),
      .pbr_eop     (pbr_eop),
      .pbr_bytes   (pbr_bytes),
      .pbr_err     (pbr_err),
      .pbr_id      (pbr_id),
      .pbr_last    ('1),
      .pbr_data    (pbr_data),
      .pbr_ready   (pbr_ready),
      .entered     (2'd2),
      .entered_bank(1'b0),
      .force_on    (1'b0),
      .old_waiting (old_waiting),
      .rec_valid   (rec_valid),
      .rec_id      (rec_id),
      .rec_port    (rec_port),
      .rec_drop    (rec_drop),
      .rec_err     (rec_err),
      .rec_bank    (rec_bank),
      .rec_mark    ('0),
      .rec_hlen_old(rec_hlen_old),
      .rec_hlen_new(rec_hlen_new),
      .rec_hdr     (rec_hdr),
      .rec_ptp     ('0),
      .rec_ready   (rec_ready),
      .tx_valid    (tx_valid),
      .tx_sop      (tx_sop),
      .tx_eop      (tx_eop),
      .tx_bytes    (tx_bytes),
      .tx_err      (tx_err),
      .tx_port     (tx_port),
      .tx_data     (tx_data),
      .tx_ptp      (),
      .tx_job_sum  (),
      .tx_final    (),
      .tx_ready    (tx_ready),
      .pkts_out    (pkts_out),
      .mismatch    (mismatch),
      .finished    (finished),
      .finals_made (finals_made),
      .finals_sent (finals_sent),
      .drops       (drops),
      .dp_err      (dp_err)
  );

  // RESET
  logic live_q = 1'b0;  // a reset has been seen
  logic check;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b1;
  end

  assign check = live_q && rst_n;

  // Reset in the first cycle only, so the depth is spent on traffic
  logic [TAG_W-1:0] watch_tag_q;
  logic [LEN_W-1:0] watch_offset_q;
  logic [LEN_W-1:0] watch_header_q;

  always_ff @(posedge clk) begin
    watch_tag_q    <= watch_tag;
    watch_offset_q <= watch_offset;
    watch_header_q <= watch_header;
  end

  always_comb begin
    assume (rst_n == live_q);
    assume (watch_offset < LEN_W'(PACKET_BYTES) && watch_header < LEN_W'(HEADER_BYTES));
    if (live_q) begin
      assume (watch_tag == watch_tag_q);
      assume (watch_offset == watch_offset_q && watch_header == watch_header_q);
    end
  end

`ifdef RLGN_DEEP
  // DEEP TASKS
  // The deep tasks run at segments of two bytes, header regions of eight
  // bytes, a store of four segments and four jobs, with at most three
  // packets a run (TAG_W 2), to depth 13. The longest packet checked whole
  // there leaves over three egress beats behind another packet
  // (c_three_beats, step 12). To reach it in time, these tasks hold the
  // egress ready and keep every packet (no drop, deparse error, bank
  // mismatch or buffer error), which the tasks at depth 11 vary.
  //
  // The job index cannot wrap with three packets and four jobs. At TAG_W 3
  // the fifth packet of a run takes job 0 again with segments in reused
  // store entries, and leaves over three beats at step 17 at the earliest
  // (wrap_reach), beyond the depth these tasks finish in.
  always_comb begin
    if (check) begin
      assume (tx_ready);
      assume (pbr_err == '0);
      assume (rec_drop == '0 && rec_err == '0 && rec_bank == '0);
    end
  end

`endif
  // BUFFER STREAM
  // Packets arrive in tag order with consecutive IDs, contiguous, with full
  // segments up to the EOP.
  logic                                             pbr_fire;
  logic [              TAG_W-1:0]                   rec_tag_q;  // tag of the next record
  logic [              TAG_W-1:0]                   buf_tag_q;  // tag of the next SOP
  logic                                             buf_open_q;
  logic [              LEN_W-1:0]                   buf_len_q;  // bytes of the open packet so far
  logic                                             pbr_held_q;
  logic [          READ_SEGS-1:0]                   pbr_valid_q;
  logic [          READ_SEGS-1:0]                   pbr_sop_q;
  logic [          READ_SEGS-1:0]                   pbr_eop_q;
  logic [          READ_SEGS-1:0][BYTE_COUNT_W-1:0] pbr_bytes_q;
  logic [          READ_SEGS-1:0]                   pbr_err_q;
  logic [READ_SEGS*SEGMENT_W-1:0]                   pbr_data_q;

  logic [          READ_SEGS-1:0][       TAG_W-1:0] seg_tag;
  logic [          READ_SEGS-1:0][       LEN_W-1:0] seg_base;
  logic [              TAG_W-1:0]                   buf_tag_next;
  logic                                             buf_open_next;
  logic [              LEN_W-1:0]                   buf_len_next;
  logic                                             framing_ok;

  // Packet lengths and payload offsets by tag, for the H <= L rule
  logic [               TAGS-1:0]                   len_known_q;
  logic [               TAGS-1:0][       LEN_W-1:0] len_q;
  logic [               TAGS-1:0]                   hold_known_q;
  logic [               TAGS-1:0][       LEN_W-1:0] hold_q;

  assign pbr_fire = pbr_ready && (|pbr_valid);

  always_comb begin
    buf_tag_next  = buf_tag_q;
    buf_open_next = buf_open_q;
    buf_len_next  = buf_len_q;
    framing_ok    = 1'b1;
    for (int s = 0; s < READ_SEGS; s++) begin
      seg_tag[s]  = buf_tag_next;
      seg_base[s] = buf_len_next;
      pbr_id[s]   = ID_W'(buf_tag_next);
      if (pbr_valid[s]) begin
        if (pbr_sop[s] == buf_open_next) framing_ok = 1'b0;
        if (pbr_sop[s]) begin
          if (buf_tag_next == TAG_W'(TAGS - 1)) framing_ok = 1'b0;
          buf_len_next = '0;
          seg_base[s]  = '0;
        end
        if (!pbr_eop[s] && pbr_bytes[s] != BYTE_COUNT_W'(SEGMENT_BYTES)) framing_ok = 1'b0;
        if (pbr_bytes[s] == '0 || pbr_bytes[s] > BYTE_COUNT_W'(SEGMENT_BYTES)) framing_ok = 1'b0;
        buf_len_next = buf_len_next + LEN_W'(pbr_bytes[s]);
        if (buf_len_next > LEN_W'(PACKET_BYTES)) framing_ok = 1'b0;
        buf_open_next = !pbr_eop[s];
        if (pbr_eop[s]) begin
          if (hold_known_q[buf_tag_next] && hold_q[buf_tag_next] > buf_len_next) framing_ok = 1'b0;
          for (int i = 0; i < 2; i++) begin
            if (rec_valid[i] && rec_tag_q + TAG_W'(i) == buf_tag_next
                && LEN_W'(rec_hlen_old[i]) > buf_len_next)
              framing_ok = 1'b0;
          end
          buf_tag_next = buf_tag_next + TAG_W'(1);
        end
      end
    end
  end

  always_comb begin
    pbr_data = '0;
    for (int s = 0; s < READ_SEGS; s++) begin
      for (int b = 0; b < SEGMENT_BYTES; b++) begin
        if (seg_tag[s] == watch_tag && seg_base[s] + LEN_W'(b) == watch_offset)
          pbr_data[s*SEGMENT_W+8*b+:8] = pbr_data_in[s*SEGMENT_W+8*b+:8];
      end
    end
    rec_hdr = '0;
    for (int i = 0; i < 2; i++) begin
      for (int b = 0; b < HEADER_BYTES; b++) begin
        if (rec_tag_q + TAG_W'(i) == watch_tag && LEN_W'(b) == watch_header)
          rec_hdr[i][8*b+:8] = rec_hdr_in[i][8*b+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_tag_q   <= '0;
      buf_open_q  <= 1'b0;
      buf_len_q   <= '0;
      pbr_held_q  <= 1'b0;
      len_known_q <= '0;
    end else begin
      pbr_held_q <= (|pbr_valid) && !pbr_ready;
      if (pbr_fire) begin
        buf_tag_q  <= buf_tag_next;
        buf_open_q <= buf_open_next;
        buf_len_q  <= buf_len_next;
        for (int s = 0; s < READ_SEGS; s++) begin
          if (pbr_valid[s] && pbr_eop[s]) begin
            len_known_q[seg_tag[s]] <= 1'b1;
            len_q[seg_tag[s]]       <= seg_base[s] + LEN_W'(pbr_bytes[s]);
          end
        end
      end
    end
    pbr_valid_q <= pbr_valid;
    pbr_sop_q   <= pbr_sop;
    pbr_eop_q   <= pbr_eop;
    pbr_bytes_q <= pbr_bytes;
    pbr_err_q   <= pbr_err;
    pbr_data_q  <= pbr_data_in;
  end

  always_comb begin
    if (check) begin
      assume ((pbr_valid & (pbr_valid + READ_SEGS'(1))) == '0);
      assume (framing_ok || pbr_valid == '0);
      if (pbr_held_q) begin
        assume (pbr_valid == pbr_valid_q && pbr_sop == pbr_sop_q && pbr_eop == pbr_eop_q);
        assume (pbr_bytes == pbr_bytes_q && pbr_err == pbr_err_q && pbr_data_in == pbr_data_q);
      end
    end
  end

  // RECORD STREAM
  // One record for every buffer packet, in the same order. Every packet
  // enters the lanes with bank 0, so a record of bank 1 is a mismatch.
  logic                           rec_fire;
  logic                           rec_held_q;
  logic [1:0]                     rec_valid_q;
  logic [1:0][        PORT_W-1:0] rec_port_q;
  logic [1:0]                     rec_drop_q;
  logic [1:0]                     rec_err_q;
  logic [1:0]                     rec_bank_q;
  logic [1:0][      OFFSET_W-1:0] rec_hlen_old_q;
  logic [1:0][  HEADER_LEN_W-1:0] rec_hlen_new_q;
  logic [1:0][HEADER_BYTES*8-1:0] rec_hdr_q;
  logic                           rec_ok;

  assign rec_fire = rec_ready && rec_valid[0];

  always_comb begin
    rec_ok = 1'b1;
    for (int i = 0; i < 2; i++) begin
      automatic logic [TAG_W-1:0] tag = rec_tag_q + TAG_W'(i);
      rec_id[i] = ID_W'(tag);
      if (rec_valid[i]) begin
        if (rec_tag_q + TAG_W'(i) == TAG_W'(TAGS - 1) || rec_tag_q == TAG_W'(TAGS - 1))
          rec_ok = 1'b0;
        if (rec_hlen_new[i] > HEADER_LEN_W'(HEADER_BYTES)) rec_ok = 1'b0;
        if (len_known_q[tag] && LEN_W'(rec_hlen_old[i]) > len_q[tag]) rec_ok = 1'b0;
        if (LEN_W'(rec_hlen_old[i]) > LEN_W'(PACKET_BYTES)) rec_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_tag_q    <= '0;
      rec_held_q   <= 1'b0;
      hold_known_q <= '0;
    end else begin
      rec_held_q <= rec_valid[0] && !rec_ready;
      if (rec_fire) begin
        rec_tag_q <= rec_tag_q + TAG_W'(rec_valid[1] ? 2 : 1);
        for (int i = 0; i < 2; i++) begin
          if (rec_valid[i]) begin
            hold_known_q[rec_tag_q+TAG_W'(i)] <= 1'b1;
            hold_q[rec_tag_q+TAG_W'(i)]       <= LEN_W'(rec_hlen_old[i]);
          end
        end
      end
    end
    rec_valid_q    <= rec_valid;
    rec_port_q     <= rec_port;
    rec_drop_q     <= rec_drop;
    rec_err_q      <= rec_err;
    rec_bank_q     <= rec_bank;
    rec_hlen_old_q <= rec_hlen_old;
    rec_hlen_new_q <= rec_hlen_new;
    rec_hdr_q      <= rec_hdr_in;
  end

  always_comb begin
    if (check) begin
      assume (!rec_valid[1] || rec_valid[0]);
      assume (rec_ok || !rec_valid[0]);
      if (rec_held_q) begin
        assume (rec_valid == rec_valid_q && rec_port == rec_port_q && rec_drop == rec_drop_q);
        assume (rec_err == rec_err_q && rec_bank == rec_bank_q && rec_hdr_in == rec_hdr_q);
        assume (rec_hlen_old == rec_hlen_old_q && rec_hlen_new == rec_hlen_new_q);
      end
    end
  end

  // WATCHED PACKET ON THE WAY IN
  logic              watch_rec_q;  // its record is in
  logic              watch_keep_q;
  logic [PORT_W-1:0] watch_port_q;
  logic [ LEN_W-1:0] watch_hold_q;
  logic [ LEN_W-1:0] watch_hnew_q;
  logic [       7:0] watch_hdr_byte_q;
  logic [   TAG_W:0] kept_before_q;  // kept packets ahead of it
  logic [   TAG_W:0] kept_q;  // kept records in all
  logic              watch_seen_q;  // its EOP is in
  logic [ LEN_W-1:0] watch_len_q;
  logic              watch_err_q;
  logic              watch_byte_in_q;
  logic [       7:0] watch_byte_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_rec_q     <= 1'b0;
      kept_before_q   <= '0;
      kept_q          <= '0;
      watch_seen_q    <= 1'b0;
      watch_byte_in_q <= 1'b0;
    end else begin
      if (rec_fire) begin
        for (int i = 0; i < 2; i++) begin
          if (rec_valid[i]) begin
            automatic logic [TAG_W-1:0] tag = rec_tag_q + TAG_W'(i);
            automatic logic keep = !rec_drop[i] && !rec_err[i] && !rec_bank[i];
            if (tag == watch_tag && !watch_rec_q) begin
              watch_rec_q      <= 1'b1;
              watch_keep_q     <= keep;
              watch_port_q     <= rec_port[i];
              watch_hold_q     <= LEN_W'(rec_hlen_old[i]);
              watch_hnew_q     <= LEN_W'(rec_hlen_new[i]);
              watch_hdr_byte_q <= rec_hdr[i][8*watch_header[$clog2(HEADER_BYTES)-1:0]+:8];
            end
          end
        end
        kept_q <= kept_q + (TAG_W + 1)'(rec_valid[0] && !rec_drop[0] && !rec_err[0] && !rec_bank[0])
                         + (TAG_W + 1)'(rec_valid[1] && !rec_drop[1] && !rec_err[1] && !rec_bank[1]);
        kept_before_q <= kept_before_q
            + (TAG_W + 1)'(rec_valid[0] && !rec_drop[0] && !rec_err[0] && !rec_bank[0]
                           && rec_tag_q < watch_tag)
            + (TAG_W + 1)'(rec_valid[1] && !rec_drop[1] && !rec_err[1] && !rec_bank[1]
                           && rec_tag_q + TAG_W'(1) < watch_tag);
      end
      if (pbr_fire) begin
        for (int s = 0; s < READ_SEGS; s++) begin
          if (pbr_valid[s] && seg_tag[s] == watch_tag && !watch_seen_q) begin
            if (watch_offset >= seg_base[s] && watch_offset < seg_base[s] + LEN_W'(pbr_bytes[s])) begin
              watch_byte_in_q <= 1'b1;
              watch_byte_q    <= pbr_data[s*SEGMENT_W+8*(watch_offset-seg_base[s])+:8];
            end
            if (pbr_eop[s]) begin
              watch_seen_q <= 1'b1;
              watch_len_q  <= seg_base[s] + LEN_W'(pbr_bytes[s]);
              watch_err_q  <= pbr_err[s];
            end
          end
        end
      end
    end
  end

  // EGRESS
  logic             tx_fire;
  logic [  TAG_W:0] sent_q;  // egress packets started
  logic             tx_open_q;
  logic             tx_watch_q;  // the open egress packet is the watched one
  logic [LEN_W-1:0] tx_len_q;
  logic [  TAG_W:0] sent_next;
  logic             tx_open_next;
  logic             tx_watch_next;
  logic [LEN_W-1:0] tx_len_next;
  logic [LEN_W-1:0] want_len;  // H' + L - H, before padding
  logic [LEN_W-1:0] body_at;  // egress offset of the watched buffer byte
  logic             body_checked;
  logic             extra_ok;
  logic             port_ok;
  logic             byte_ok;
  logic             header_ok;
  logic             zero_ok;
  logic             len_ok;
  logic             err_ok;
  logic             framing_out_ok;
  logic             watch_done;  // the watched packet left whole this cycle
  logic             watch_in_beat;
  logic             body_hit;
  logic             header_hit;
  logic [      1:0] watch_beats_q;  // egress beats it has used, up to 3

  assign tx_fire = tx_ready && (|tx_valid);
  assign want_len = watch_hnew_q + watch_len_q - watch_hold_q;
  assign body_at = watch_hnew_q + watch_offset - watch_hold_q;
  // A body byte, unless its packet has ended short of it
  assign body_checked = watch_offset >= watch_hold_q
      && !(watch_seen_q && watch_offset >= watch_len_q);

  always_comb begin
    sent_next      = sent_q;
    tx_open_next   = tx_open_q;
    tx_watch_next  = tx_watch_q;
    tx_len_next    = tx_len_q;
    extra_ok       = 1'b1;
    port_ok        = 1'b1;
    byte_ok        = 1'b1;
    header_ok      = 1'b1;
    zero_ok        = 1'b1;
    len_ok         = 1'b1;
    err_ok         = 1'b1;
    framing_out_ok = 1'b1;
    watch_done     = 1'b0;
    watch_in_beat  = 1'b0;
    body_hit       = 1'b0;
    header_hit     = 1'b0;
    if (tx_fire) begin
      for (int s = 0; s < EGRESS_SEGS; s++) begin
        if (tx_valid[s]) begin
          if (tx_sop[s] == tx_open_next) framing_out_ok = 1'b0;
          if (tx_sop[s]) begin
            if (sent_next >= kept_q) extra_ok = 1'b0;
            tx_watch_next = watch_rec_q && watch_keep_q && (sent_next == kept_before_q);
            if (tx_watch_next && tx_port[s] != watch_port_q) port_ok = 1'b0;
            sent_next   = sent_next + (TAG_W + 1)'(1);
            tx_len_next = '0;
          end
          if (tx_watch_next) watch_in_beat = 1'b1;
          for (int b = 0; b < SEGMENT_BYTES; b++) begin
            automatic logic [LEN_W-1:0] at = tx_len_next + LEN_W'(b);
            automatic logic [7:0] out = tx_data[s*SEGMENT_W+8*b+:8];
            automatic
            logic
            at_header = tx_watch_next && at == watch_header && watch_header < watch_hnew_q;
            automatic logic at_body = tx_watch_next && at == body_at && body_checked;
            if (!tx_eop[s] || BYTE_COUNT_W'(b) < tx_bytes[s]) begin
              if (at_header) header_hit = 1'b1;
              if (at_body) body_hit = 1'b1;
              if (at_header && out != watch_hdr_byte_q) header_ok = 1'b0;
              if (at_body && (!watch_byte_in_q || out != watch_byte_q)) byte_ok = 1'b0;
              if (!at_header && !at_body && out != 8'h00) zero_ok = 1'b0;
            end
          end
          if (tx_watch_next && tx_eop[s]) begin
            if (!watch_seen_q) len_ok = 1'b0;
            else if (want_len < LEN_W'(MIN_BYTES))
              len_ok = (tx_len_next + LEN_W'(tx_bytes[s])) == LEN_W'(MIN_BYTES);
            else len_ok = (tx_len_next + LEN_W'(tx_bytes[s])) == want_len;
            if (tx_err[s] != watch_err_q) err_ok = 1'b0;
            watch_done = 1'b1;
          end
          tx_len_next  = tx_len_next + (tx_eop[s] ? LEN_W'(tx_bytes[s]) : LEN_W'(SEGMENT_BYTES));
          tx_open_next = !tx_eop[s];
          if (tx_eop[s]) tx_watch_next = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q        <= '0;
      tx_open_q     <= 1'b0;
      tx_watch_q    <= 1'b0;
      tx_len_q      <= '0;
      watch_beats_q <= '0;
    end else begin
      sent_q     <= sent_next;
      tx_open_q  <= tx_open_next;
      tx_watch_q <= tx_watch_next;
      tx_len_q   <= tx_len_next;
      if (watch_in_beat && watch_beats_q != 2'd3) watch_beats_q <= watch_beats_q + 2'd1;
    end
  end

  // WATCHED PACKET IN THE STORE
  // Its segments are those written after the SOP of kept packet number
  // kept_before_q. One written at sequence STORE or later lands in a reused
  // store entry.
  logic [TAG_W:0] stored_sops_q;  // kept SOPs written to the store
  logic           watch_store_wrap_q;
  logic           watch_job_wrap;

  always_ff @(posedge clk) begin
    automatic logic [TAG_W:0] sops = stored_sops_q;
    if (!rst_n) begin
      stored_sops_q      <= '0;
      watch_store_wrap_q <= 1'b0;
    end else begin
      for (int s = 0; s < READ_SEGS; s++) begin
        if (u_core.fill.step_wr[s]) begin
          if (u_core.fill.step_new[s]) sops = sops + (TAG_W + 1)'(1);
          if (watch_rec_q && watch_keep_q && sops == kept_before_q + (TAG_W + 1)'(1)
              && u_core.u_store.wr_pos[s] >= SEQUENCE_W'(STORE))
            watch_store_wrap_q <= 1'b1;
        end
      end
      stored_sops_q <= sops;
    end
  end

  // One job a kept packet, so its job index has wrapped once JOBS went before
  assign watch_job_wrap = kept_before_q >= (TAG_W + 1)'(JOBS);

  // PROPERTIES
  // Two groups, run as separate tasks to share the work between cores
  always_comb begin
    if (check) begin
`ifdef RLGN_COVER
      c_packet : cover (watch_done && watch_len_q > LEN_W'(SEGMENT_BYTES));
      c_bytes : cover (watch_done && body_hit && header_hit && watch_hold_q != watch_hnew_q);
      c_padded : cover (watch_done && want_len < LEN_W'(MIN_BYTES));
`ifdef RLGN_DEEP
      c_three_beats : cover (watch_done && watch_beats_q >= 2'd2 && kept_before_q != '0);
`ifdef RLGN_WRAP
      c_store_wrap : cover (watch_done && watch_store_wrap_q);
      c_job_wrap : cover (watch_done && watch_job_wrap);
      c_three_beats_wrap :
      cover (watch_done && watch_beats_q >= 2'd2 && kept_before_q != '0 && watch_store_wrap_q
             && watch_job_wrap);
`endif
`else
      c_dropped_ahead : cover (watch_done && TAG_W'(kept_before_q) < watch_tag);
`endif
`elsif RLGN_BYTES
      a_header_byte : assert (header_ok);
      a_body_byte : assert (byte_ok);
      a_other_bytes_zero : assert (zero_ok);
`else
      a_tx_prefix : assert ((tx_valid & (tx_valid + EGRESS_SEGS'(1))) == '0);
      a_tx_framing : assert (framing_out_ok);
      a_no_extra_packet : assert (extra_ok);
      a_port : assert (port_ok);
      a_length : assert (len_ok);
      a_error_flag : assert (err_ok);
`endif
    end
  end

endmodule
