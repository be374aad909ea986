module tb_rx
  import ppu_pkg::*;
  import tb_dpi_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic [TS_W-1:0]           ts,
  input  longint                    cycle,
  output logic [SEGS-1:0]           rx_valid,
  output logic [SEGS-1:0]           rx_sop,
  output logic [SEGS-1:0]           rx_eop,
  output logic [SEGS*SEG_CNT_W-1:0] rx_bytes,
  output logic [SEGS-1:0]           rx_err,
  output logic [SEGS*PORT_W-1:0]    rx_port,
  output logic [BUS_W-1:0]          rx_data,
  output logic [SEGS*TS_W-1:0]      rx_ts,     // receive time at SOP, driven when stamps is set
  output logic [SEGS*ID_W-1:0]      rx_id,     // expected ID of each SOP segment
  output logic [SEGS-1:0]           rx_keep,   // segments the packet buffer port must repeat
  output logic [SEGS-1:0]           rx_keep_sop
);

  localparam int WIRE_RATE  = 150;             // wire bytes a cycle at 400 Gb/s
  localparam int WIRE_EXTRA = 24;              // preamble, FCS and gap
  localparam int CREDIT_CAP = 4 * 84;

  // PACING MODES
  localparam int PACE_LINE  = 0;               // deficit meter, full-speed continuation
  localparam int PACE_CUT   = 1;               // deficit meter, bytes released at wire speed
  localparam int PACE_RAND  = 2;               // random starts and idle beats

  int  pace_mode      = PACE_LINE;
  int  idle_percent   = 0;                     // random mode, idle beats in percent
  int  start_percent  = 100;                   // random mode, chance of a start at a free segment
  int  fault_percent  = 0;                     // chance of a bus fault at a free segment
  bit  align_long     = 1'b0;                  // packets over 1,024 bytes start in segment 3
  bit  enable         = 1'b0;
  bit  start_in_reset = 1'b0;                  // the last reset cycle drives a start
  bit  stamps         = 1'b0;                  // per-frame receive times, else ts on every segment

  // BUS FAULTS
  localparam int FAULT_IDLE_DATA = 0;
  localparam int FAULT_SOP_OPEN  = 1;
  localparam int FAULT_EOP_IDLE  = 2;

  // PACKET STATE
  int          open_index;
  int          open_len;
  int          open_sent;
  longint      open_start;
  bit [PORT_W-1:0] open_port;
  bit          open_err;
  bit          have_next;
  int          next_index;
  int          next_len;
  bit [PORT_W-1:0] next_port;
  bit          next_err;
  int          balance;
  int unsigned next_id;
  int          starts;
  int          cut_packets;
  int          open_merge;                     // segment of the open packet that carries a stray SOP
  bit          seen_sop;                       // faults only count after the first SOP
  int          faults[3];
  int          paced_idle;                     // idle beats inside an open packet
  int          full_start_beats;               // beats with a SOP in every segment

  function automatic bit fetch_next();
    int len;
    byte unsigned port;
    bit err;
    int index;
    if (have_next) return 1'b1;
    index = tb_rx_next(len, port, err);
    if (index < 0) return 1'b0;
    have_next = 1'b1;
    next_index = index;
    next_len = len;
    next_port = port;
    next_err = err;
    return 1'b1;
  endfunction

  function automatic bit released();
    if (pace_mode != PACE_CUT) return 1'b1;
    return open_sent <= WIRE_RATE * int'(cycle - open_start);
  endfunction

  always @(posedge clk) begin
    logic [SEGS-1:0]           valid;
    logic [SEGS-1:0]           sop;
    logic [SEGS-1:0]           eop;
    logic [SEGS*SEG_CNT_W-1:0] bytes;
    logic [SEGS-1:0]           err;
    logic [SEGS*PORT_W-1:0]    port;
    logic [BUS_W-1:0]          data;
    logic [SEGS*ID_W-1:0]      ids;
    logic [SEGS-1:0]           keep;
    logic [SEGS-1:0]           keep_sop;
    logic [SEGS*TS_W-1:0]      times;
    bit   [SEG_W-1:0]          segment;
    int                        seg;
    bit                        idle;
    int                        kind;

    valid = '0;
    sop   = '0;
    eop   = '0;
    bytes = '0;
    err   = '0;
    port  = '0;
    data  = '0;
    ids   = '0;
    keep  = '0;
    keep_sop = '0;
    // Segments without a SOP carry noise in stamp mode, because rx_ts is read only with rx_sop.
    for (int s = 0; s < SEGS; s++) times[s*TS_W +: TS_W] = stamps ? {$urandom, $urandom} : ts + 1;

    if (!rst_n) begin
      // A packet cut by reset is dropped from the expected streams
      if (open_index >= 0) begin
        tb_rx_cut(open_index);
        cut_packets++;
      end
      open_index = -1;
      next_id    = 0;
      balance    = 0;
      seen_sop   = 1'b0;
    end
    if (rst_n || start_in_reset) begin
      start_in_reset = 1'b0;
      balance = balance + WIRE_RATE;
      if (balance > CREDIT_CAP) balance = CREDIT_CAP;

      idle = !enable;
      if (pace_mode == PACE_RAND && $urandom_range(99) < idle_percent) idle = 1'b1;
      if (open_index >= 0 && !released()) begin
        idle = 1'b1;
        paced_idle++;
      end

      seg = 0;
      while (!idle && seg < SEGS) begin
        // FAULT OUTSIDE A PACKET
        if (open_index < 0 && seen_sop && fault_percent > 0 && $urandom_range(99) < fault_percent) begin
          kind = $urandom_range(1) ? FAULT_EOP_IDLE : FAULT_IDLE_DATA;
          valid[seg] = 1'b1;
          data[seg*SEG_W +: SEG_W] = {16{$urandom}};
          if (kind == FAULT_EOP_IDLE) begin
            eop[seg] = 1'b1;
            err[seg] = 1'($urandom_range(1));
            bytes[seg*SEG_CNT_W +: SEG_CNT_W] = SEG_CNT_W'($urandom_range(SEG_BYTES, 1));
          end
          faults[kind]++;
          tb_bus_fault(kind);
          seg++;
          continue;
        end

        // START
        if (open_index < 0 && align_long && seg != SEGS - 1 && fetch_next() && next_len > 1024) begin
          seg++;
          continue;
        end
        if (open_index < 0) begin
          if (pace_mode == PACE_RAND) begin
            if ($urandom_range(99) >= start_percent) break;
          end else if (balance < 0) begin
            break;
          end
          if (!fetch_next()) break;
          have_next  = 1'b0;
          open_index = next_index;
          open_len   = next_len;
          open_port  = next_port;
          open_err   = next_err;
          open_sent  = 0;
          open_start = cycle;
          balance    = balance - (open_len + WIRE_EXTRA);
          // The beat is sampled one edge later, when ts and cycle have moved on by one
          times[seg*TS_W +: TS_W] = stamps ? tb_rx_stamp(open_index, seg, ts + 1, cycle + 1) : ts + 1;
          tb_rx_sop(open_index, next_id, times[seg*TS_W +: TS_W], cycle + 1);
          open_merge = tb_rx_merge(open_index);
          seen_sop = 1'b1;
          sop[seg] = 1'b1;
          keep_sop[seg] = 1'b1;
          port[seg*PORT_W +: PORT_W] = open_port;
          ids[seg*ID_W +: ID_W] = ID_W'(next_id);
          next_id = (next_id + 1) & 32'hFFFF;
          starts++;
        end

        // SEGMENT
        // A stray SOP merges the next bytes into the open packet.
        if (open_sent > 0 && open_sent / SEG_BYTES == open_merge) begin
          sop[seg] = 1'b1;
          port[seg*PORT_W +: PORT_W] = PORT_W'($urandom);
          faults[FAULT_SOP_OPEN]++;
          tb_bus_fault(FAULT_SOP_OPEN);
        end
        tb_rx_seg(open_index, open_sent / SEG_BYTES, segment);
        valid[seg] = 1'b1;
        keep[seg]  = 1'b1;
        data[seg*SEG_W +: SEG_W] = segment;
        if (open_len - open_sent <= SEG_BYTES) begin
          eop[seg] = 1'b1;
          err[seg] = open_err;
          bytes[seg*SEG_CNT_W +: SEG_CNT_W] = SEG_CNT_W'(open_len - open_sent);
          open_sent  = open_len;
          open_index = -1;
        end else begin
          open_sent += SEG_BYTES;
        end
        seg++;
      end
    end

    if (&keep_sop) full_start_beats++;
    rx_valid <= valid;
    rx_sop   <= sop;
    rx_eop   <= eop;
    rx_bytes <= bytes;
    rx_err   <= err;
    rx_port  <= port;
    rx_data  <= data;
    rx_ts    <= times;
    rx_id    <= ids;
    rx_keep  <= keep;
    rx_keep_sop <= keep_sop;
  end

  initial begin
    open_index  = -1;
    have_next   = 1'b0;
    balance     = 0;
    next_id     = 0;
    starts      = 0;
    cut_packets = 0;
    open_merge  = -1;
    seen_sop    = 1'b0;
    faults      = '{0, 0, 0};
    paced_idle  = 0;
    full_start_beats = 0;
  end

  function automatic bit busy();
    return open_index >= 0 || have_next || tb_rx_pending() > 0;
  endfunction

endmodule
