module tb_pbuf
  import ppu_pkg::*;
  import tb_dpi_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  longint                       cycle,

  // receive bus as driven, for the write port check
  input  logic [SEGS-1:0]              rx_valid,
  input  logic [SEGS-1:0]              rx_sop,
  input  logic [SEGS-1:0]              rx_eop,
  input  logic [SEGS*SEG_CNT_W-1:0]    rx_bytes,
  input  logic [SEGS-1:0]              rx_err,
  input  logic [BUS_W-1:0]             rx_data,
  input  logic [SEGS*ID_W-1:0]         rx_id,

  input  logic [SEGS-1:0]              pbw_valid,
  input  logic [SEGS-1:0]              pbw_sop,
  input  logic [SEGS-1:0]              pbw_eop,
  input  logic [SEGS*SEG_CNT_W-1:0]    pbw_bytes,
  input  logic [SEGS-1:0]              pbw_err,
  input  logic [SEGS*ID_W-1:0]         pbw_id,
  input  logic [SEGS-1:0]              pbw_discard,
  input  logic [BUS_W-1:0]             pbw_data,

  output logic [RD_SEGS-1:0]           pbr_valid,
  output logic [RD_SEGS-1:0]           pbr_sop,
  output logic [RD_SEGS-1:0]           pbr_eop,
  output logic [RD_SEGS*SEG_CNT_W-1:0] pbr_bytes,
  output logic [RD_SEGS-1:0]           pbr_err,
  output logic [RD_SEGS*ID_W-1:0]      pbr_id,
  output logic [RD_BUS_W-1:0]          pbr_data,
  input  logic                         pbr_ready
);

  localparam int PBW_DELAY = 4;

  typedef struct {
    bit [SEG_W-1:0]     data;
    bit                 sop;
    bit                 eop;
    bit                 err;
    bit [SEG_CNT_W-1:0] bytes;
    bit [ID_W-1:0]      id;
  } segment_t;

  typedef struct packed {
    logic [SEGS-1:0]           valid;
    logic [SEGS-1:0]           sop;
    logic [SEGS-1:0]           eop;
    logic [SEGS*SEG_CNT_W-1:0] bytes;
    logic [SEGS-1:0]           err;
    logic [BUS_W-1:0]          data;
    logic [SEGS*ID_W-1:0]      id;
  } beat_t;

  int  stall_percent = 0;     // read beats held back
  bit  full_beats    = 1'b0;  // every read beat carries six segments when it can
  bit  check_write   = 1'b1;

  segment_t writing[$];       // packet being written
  segment_t kept[$];          // whole packets ready to read, in ID order
  bit       write_open;
  beat_t    rx_history[PBW_DELAY];
  int       history_fill;
  int       discards;
  int       kept_packets;
  int       write_mismatches;
  int       read_packets;

  // WRITE PORT CHECK
  task automatic check_beat(input beat_t expected);
    for (int s = 0; s < SEGS; s++) begin
      if (pbw_valid[s] !== expected.valid[s]) begin
        fail($sformatf("pbw seg %0d valid %b, expected %b at cycle %0d", s, pbw_valid[s], expected.valid[s], cycle));
        write_mismatches++;
        continue;
      end
      if (!expected.valid[s]) continue;
      if (pbw_sop[s] !== expected.sop[s] || pbw_eop[s] !== expected.eop[s] ||
          pbw_data[s*SEG_W +: SEG_W] !== expected.data[s*SEG_W +: SEG_W] ||
          (expected.eop[s] && (pbw_bytes[s*SEG_CNT_W +: SEG_CNT_W] !== expected.bytes[s*SEG_CNT_W +: SEG_CNT_W] ||
                               pbw_err[s] !== expected.err[s])) ||
          (expected.sop[s] && pbw_id[s*ID_W +: ID_W] !== expected.id[s*ID_W +: ID_W])) begin
        fail($sformatf("pbw seg %0d differs from the receive beat %0d cycles earlier at cycle %0d (sop %b/%b eop %b/%b id %h/%h)",
               s, PBW_DELAY, cycle, pbw_sop[s], expected.sop[s], pbw_eop[s], expected.eop[s],
               pbw_id[s*ID_W +: ID_W], expected.id[s*ID_W +: ID_W]));
        write_mismatches++;
      end
    end
  endtask

  // WRITE SIDE
  always @(posedge clk) begin
    beat_t current;
    segment_t segment;

    current = '{valid: rx_valid, sop: rx_sop, eop: rx_eop, bytes: rx_bytes, err: rx_err,
                data: rx_data, id: rx_id};
    if (!rst_n) begin
      writing.delete();
      kept.delete();
      write_open   = 1'b0;
      history_fill = 0;
    end else begin
      if (check_write && history_fill >= PBW_DELAY) check_beat(rx_history[PBW_DELAY-1]);
      for (int s = 0; s < SEGS; s++) begin
        if (pbw_valid[s] !== 1'b1) continue;
        segment.data  = pbw_data[s*SEG_W +: SEG_W];
        segment.sop   = pbw_sop[s];
        segment.eop   = pbw_eop[s];
        segment.err   = pbw_err[s];
        segment.bytes = pbw_bytes[s*SEG_CNT_W +: SEG_CNT_W];
        segment.id    = pbw_id[s*ID_W +: ID_W];
        if (segment.sop) begin
          if (write_open) fail($sformatf("pbw SOP inside an open packet at cycle %0d", cycle));
          writing.delete();
          write_open = 1'b1;
        end
        if (!write_open) begin
          fail($sformatf("pbw segment outside a packet at cycle %0d", cycle));
          continue;
        end
        if (!segment.eop) segment.bytes = SEG_CNT_W'(SEG_BYTES);
        writing.push_back(segment);
        if (segment.eop) begin
          write_open = 1'b0;
          if (pbw_discard[s]) begin
            discards++;
            tb_pbw_discard(writing[0].id);
          end else begin
            foreach (writing[i]) kept.push_back(writing[i]);
            kept_packets++;
            tb_pbw_kept(writing[0].id, cycle);
          end
          writing.delete();
        end
      end
    end

    // the history holds the beats as the DUT sampled them
    for (int i = PBW_DELAY - 1; i > 0; i--) rx_history[i] = rx_history[i-1];
    rx_history[0] = current;
    if (rst_n && history_fill < PBW_DELAY) history_fill++;
  end

  // READ SIDE
  always @(posedge clk) begin
    int count;
    segment_t segment;

    if (!rst_n) begin
      pbr_valid <= '0;
      pbr_sop   <= '0;
      pbr_eop   <= '0;
      pbr_bytes <= '0;
      pbr_err   <= '0;
      pbr_id    <= '0;
      pbr_data  <= '0;
    end else if (!(|pbr_valid && !pbr_ready)) begin
      if (|pbr_valid) begin
        for (int s = 0; s < RD_SEGS; s++) if (pbr_valid[s] && pbr_eop[s]) read_packets++;
      end
      count = full_beats ? RD_SEGS : $urandom_range(RD_SEGS, 1);
      if ($urandom_range(99) < stall_percent) count = 0;
      if (count > kept.size()) count = kept.size();
      pbr_valid <= '0;
      pbr_sop   <= '0;
      pbr_eop   <= '0;
      pbr_bytes <= '0;
      pbr_err   <= '0;
      pbr_id    <= '0;
      pbr_data  <= '0;
      for (int s = 0; s < count; s++) begin
        segment = kept.pop_front();
        pbr_valid[s] <= 1'b1;
        pbr_sop[s]   <= segment.sop;
        pbr_eop[s]   <= segment.eop;
        pbr_err[s]   <= segment.eop & segment.err;
        pbr_bytes[s*SEG_CNT_W +: SEG_CNT_W] <= segment.eop ? segment.bytes : '0;
        pbr_id[s*ID_W +: ID_W]              <= segment.sop ? segment.id : '0;
        pbr_data[s*SEG_W +: SEG_W]          <= segment.data;
      end
    end
  end

  initial begin
    write_open       = 1'b0;
    history_fill     = 0;
    discards         = 0;
    kept_packets     = 0;
    write_mismatches = 0;
    read_packets     = 0;
  end

  function automatic int stored_segments();
    return kept.size();
  endfunction

endmodule
