// Egress register that stamps the PTP correctionField or the INT time fields at the take.
module ppu_dprs_ptp
  import ppu_pkg::*;
#(
    parameter int SEGMENTS = SEGS,
    parameter int SEGMENT_BYTES = SEG_BYTES,
    parameter int HEADER_LEN_W = HLEN_W,
    localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1),
    localparam int BEAT_BYTES = SEGMENTS * SEGMENT_BYTES,
    localparam int COUNT_W = $clog2(SEGMENTS + 1)
) (
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] ts,

    // BEAT FROM THE SKID BUFFER
    input logic [SEGMENTS-1:0] in_valid,
    input logic [SEGMENTS-1:0] in_sop,
    input logic [SEGMENTS-1:0] in_eop,
    input logic [SEGMENTS-1:0][BYTE_COUNT_W-1:0] in_bytes,
    input logic [SEGMENTS-1:0] in_err,
    input logic [SEGMENTS-1:0][PORT_W-1:0] in_port,
    input logic [BEAT_BYTES*8-1:0] in_data,
    input ptp_job_t [SEGMENTS-1:0] in_ptp,  // at SOP, bases with the wire offset
    input job_sum_t [SEGMENTS-1:0] in_job_sum,  // word sums of those bases
    output logic in_ready,

    // EGRESS
    output logic [    SEGMENTS-1:0]                   tx_valid,
    output logic [    SEGMENTS-1:0]                   tx_sop,
    output logic [    SEGMENTS-1:0]                   tx_eop,
    output logic [    SEGMENTS-1:0][BYTE_COUNT_W-1:0] tx_bytes,
    output logic [    SEGMENTS-1:0]                   tx_err,
    output logic [    SEGMENTS-1:0][      PORT_W-1:0] tx_port,
    output logic [BEAT_BYTES*8-1:0]                   tx_data,
    input  logic                                      tx_ready,

    output logic [COUNT_W-1:0] ptp_missed,
    output logic [COUNT_W-1:0] int_missed
);

  localparam int FIELD_BYTES = 8;
  localparam int LAT_BYTES = INT_LAT_BYTES;
  localparam int CSUM_BYTES = 2;
  localparam int POS_W = $clog2((SEGMENTS - 1) * SEGMENT_BYTES + 2 ** HEADER_LEN_W + FIELD_BYTES);
  localparam int SENT_W = $clog2((2 ** HEADER_LEN_W + FIELD_BYTES) / SEGMENT_BYTES + 2);
  localparam logic [SENT_W-1:0] SENT_MAX = '1;

  // Update of one SOP segment
  typedef struct packed {
    logic                    en;
    logic                    miss;
    logic                    int_miss;
    logic                    int_job;
    logic [TS_W-1:0]         base;
    logic [TS_W-1:0]         lat_base;
    job_sum_t                sums;
    logic [15:0]             part;
    logic                    udp;
    logic                    csum_en;
    logic                    field_en;   // the 8-byte field
    logic                    lat_en;     // the 4-byte field
    logic [HEADER_LEN_W-1:0] field_pos;
    logic [HEADER_LEN_W-1:0] lat_pos;
    logic [HEADER_LEN_W-1:0] csum_pos;
  } unit_t;

  // Bytes fixed at the take of a SOP beat, for the beats after it
  typedef struct packed {
    logic                    en;
    logic                    field_en;
    logic                    lat_en;
    logic                    csum_en;
    logic [TS_W-1:0]         field;
    logic [31:0]             lat;
    logic [15:0]             csum;
    logic [HEADER_LEN_W-1:0] field_pos;
    logic [HEADER_LEN_W-1:0] lat_pos;
    logic [HEADER_LEN_W-1:0] csum_pos;
  } held_t;

  // Beat bytes start to start + n - 1, start counted from the first byte of the beat
  function automatic logic [BEAT_BYTES-1:0] span(logic [POS_W:0] start, int n);
    for (int j = 0; j < BEAT_BYTES; j++) begin
      span[j] = 1'b0;
      for (int i = 0; i < n; i++) begin
        if (start == (POS_W + 1)'(j - i)) span[j] = 1'b1;
      end
    end
  endfunction

  // Big-endian bytes of a value placed so that beat byte j reads lane j mod n
  function automatic logic [FIELD_BYTES-1:0][7:0] lanes8(logic [63:0] value, logic [2:0] start);
    for (int l = 0; l < FIELD_BYTES; l++) begin
      automatic logic [2:0] index = 3'(l) - start;
      lanes8[l] = value[63-8*int'(index)-:8];
    end
  endfunction

  function automatic logic [LAT_BYTES-1:0][7:0] lanes4(logic [31:0] value, logic [1:0] start);
    for (int l = 0; l < LAT_BYTES; l++) begin
      automatic logic [1:0] index = 2'(l) - start;
      lanes4[l] = value[31-8*int'(index)-:8];
    end
  endfunction

  function automatic logic [CSUM_BYTES-1:0][7:0] lanes2(logic [15:0] value, logic start);
    for (int l = 0; l < CSUM_BYTES; l++) begin
      automatic logic index = 1'(l) ^ start;
      lanes2[l] = value[15-8*int'(index)-:8];
    end
  endfunction

  // TIME
  // The time is registered at the port with its word sums, and again with
  // the beat register's units, which gives the lag of three cycles from the
  // sample to the take. The values of a presented beat are summed a cycle
  // ahead from the port register, so its word sums are taken there too.
  logic [TS_W-1:0] ts_port_q;
  logic [    15:0] ts_port_sum_q;
  logic [    15:0] ts_port_int_sum_q;  // words 3 to 1
  logic [    15:0] ts_port_lat_sum_q;  // words 2 and 1
  logic [TS_W-1:0] ts_q;
  logic [    15:0] ts_sum_q;
  logic [    15:0] ts_int_sum_q;
  logic [    15:0] ts_lat_sum_q;

  always_ff @(posedge clk) begin
    ts_port_q         <= ts;
    ts_port_sum_q     <= ptp_word_sum(ts);
    ts_port_int_sum_q <= time_word_sum(ts, 1, 3);
    ts_port_lat_sum_q <= time_word_sum(ts, 1, 2);
    ts_q              <= ts_port_q;
    ts_sum_q          <= ts_port_sum_q;
    ts_int_sum_q      <= ts_port_int_sum_q;
    ts_lat_sum_q      <= ts_port_lat_sum_q;
  end

  // BEAT REGISTER STATE
  logic [SEGMENTS-1:0] valid_q;
  logic [SEGMENTS-1:0] sop_q;
  logic [SEGMENTS-1:0] eop_q;
  logic [SEGMENTS-1:0][BYTE_COUNT_W-1:0] bytes_q;
  logic [SEGMENTS-1:0] err_q;
  logic [SEGMENTS-1:0][PORT_W-1:0] port_q;
  logic [BEAT_BYTES*8-1:0] data_q;
  logic [BEAT_BYTES-1:0] live_q;  // bytes that follow the time until the take
  unit_t [SEGMENTS-1:0] unit_q;
  logic [SEGMENTS-1:0][TS_W-1:0] field_q;  // values presented
  logic [SEGMENTS-1:0][31:0] lat_q;
  logic [SEGMENTS-1:0][15:0] csum_q;
  held_t held_q;
  logic [SENT_W-1:0] sent_q;  // segments of the held packet before the next load

  logic presented;
  logic load;
  logic [SEGMENTS-1:0] stamp;  // SOP segments updated in the presented beat

  assign presented = |valid_q;
  assign in_ready  = !presented || tx_ready;
  assign load      = in_ready && (|in_valid);

  always_comb begin
    for (int u = 0; u < SEGMENTS; u++) stamp[u] = valid_q[u] && unit_q[u].en;
  end

  // UNITS
  // Each segment has one PTP and one INT sum unit for the beat on offer at
  // this cycle's time. The presented beat's values are summed a cycle ahead
  // at the next cycle's time, both for the beat on offer and for the beat
  // presented, and registered, so a waiting beat reads no add and tx_ready
  // only picks between results.
  unit_t [SEGMENTS-1:0]           unit_in;
  logic  [SEGMENTS-1:0][TS_W-1:0] ptp_field_in;
  logic  [SEGMENTS-1:0][    15:0] ptp_csum_in;
  logic  [SEGMENTS-1:0][TS_W-1:0] int_field_in;
  logic  [SEGMENTS-1:0][    31:0] int_lat_in;
  logic  [SEGMENTS-1:0][    15:0] int_csum_in;
  logic  [SEGMENTS-1:0][TS_W-1:0] ptp_field_load;
  logic  [SEGMENTS-1:0][    15:0] ptp_csum_load;
  logic  [SEGMENTS-1:0][TS_W-1:0] int_field_load;
  logic  [SEGMENTS-1:0][    31:0] int_lat_load;
  logic  [SEGMENTS-1:0][    15:0] int_csum_load;
  logic  [SEGMENTS-1:0][TS_W-1:0] ptp_field_keep;
  logic  [SEGMENTS-1:0][    15:0] ptp_csum_keep;
  logic  [SEGMENTS-1:0][TS_W-1:0] int_field_keep;
  logic  [SEGMENTS-1:0][    31:0] int_lat_keep;
  logic  [SEGMENTS-1:0][    15:0] int_csum_keep;
  logic  [SEGMENTS-1:0][TS_W-1:0] field_in;
  logic  [SEGMENTS-1:0][    31:0] lat_in;
  logic  [SEGMENTS-1:0][    15:0] csum_in;
  logic  [SEGMENTS-1:0][TS_W-1:0] field_next;  // field_now of the next cycle
  logic  [SEGMENTS-1:0][    31:0] lat_next;
  logic  [SEGMENTS-1:0][    15:0] csum_next;
  logic  [SEGMENTS-1:0][TS_W-1:0] field_now;  // the presented beat at this cycle's time
  logic  [SEGMENTS-1:0][    31:0] lat_now;
  logic  [SEGMENTS-1:0][    15:0] csum_now;

  // The job kind and the INT flags are read through if statements, so a job
  // that leaves them unset is a PTP job with no INT count.
  always_comb begin
    for (int u = 0; u < SEGMENTS; u++) begin
      unit_in[u].en        = in_valid[u] && in_sop[u] && in_ptp[u].en;
      unit_in[u].miss      = in_valid[u] && in_sop[u] && in_ptp[u].miss;
      unit_in[u].int_miss  = 1'b0;
      unit_in[u].int_job   = 1'b0;
      unit_in[u].base      = in_ptp[u].base;
      unit_in[u].lat_base  = in_ptp[u].lat_base;
      unit_in[u].sums      = in_job_sum[u];
      unit_in[u].part      = in_ptp[u].csum_part;
      unit_in[u].udp       = in_ptp[u].csum_udp;
      unit_in[u].csum_en   = in_ptp[u].csum_en;
      unit_in[u].field_en  = 1'b1;
      unit_in[u].lat_en    = 1'b0;
      unit_in[u].field_pos = in_ptp[u].field_pos;
      unit_in[u].lat_pos   = in_ptp[u].lat_pos;
      unit_in[u].csum_pos  = in_ptp[u].csum_pos;
      if (in_valid[u] && in_sop[u] && in_ptp[u].int_miss) unit_in[u].int_miss = 1'b1;
      if (in_ptp[u].kind == JOB_INT) begin
        unit_in[u].int_job  = 1'b1;
        unit_in[u].field_en = in_ptp[u].field_en;
        unit_in[u].lat_en   = in_ptp[u].lat_en;
      end
    end
  end

  for (genvar u = 0; u < SEGMENTS; u++) begin : g_unit
    ppu_dprs_ptp_sum u_sum_in (
        .base    (unit_in[u].base),
        .base_sum(unit_in[u].sums.base),
        .now     (ts_q),
        .now_sum (ts_sum_q),
        .part    (unit_in[u].part),
        .udp     (unit_in[u].udp),
        .field   (ptp_field_in[u]),
        .csum    (ptp_csum_in[u])
    );

    ppu_dprs_ptp_sum u_sum_load (
        .base    (unit_in[u].base),
        .base_sum(unit_in[u].sums.base),
        .now     (ts_port_q),
        .now_sum (ts_port_sum_q),
        .part    (unit_in[u].part),
        .udp     (unit_in[u].udp),
        .field   (ptp_field_load[u]),
        .csum    (ptp_csum_load[u])
    );

    ppu_dprs_ptp_sum u_sum_keep (
        .base    (unit_q[u].base),
        .base_sum(unit_q[u].sums.base),
        .now     (ts_port_q),
        .now_sum (ts_port_sum_q),
        .part    (unit_q[u].part),
        .udp     (unit_q[u].udp),
        .field   (ptp_field_keep[u]),
        .csum    (ptp_csum_keep[u])
    );

    ppu_dprs_int_sum u_int_in (
        .ts_base     (unit_in[u].base),
        .ts_base_sum (unit_in[u].sums.base),
        .lat_base    (unit_in[u].lat_base),
        .lat_base_sum(unit_in[u].sums.lat),
        .now         (ts_q),
        .now_ts_sum  (ts_int_sum_q),
        .now_lat_sum (ts_lat_sum_q),
        .ts_en       (unit_in[u].field_en),
        .lat_en      (unit_in[u].lat_en),
        .part        (unit_in[u].part),
        .udp         (unit_in[u].udp),
        .ts_field    (int_field_in[u]),
        .lat_field   (int_lat_in[u]),
        .csum        (int_csum_in[u])
    );

    ppu_dprs_int_sum u_int_load (
        .ts_base     (unit_in[u].base),
        .ts_base_sum (unit_in[u].sums.base),
        .lat_base    (unit_in[u].lat_base),
        .lat_base_sum(unit_in[u].sums.lat),
        .now         (ts_port_q),
        .now_ts_sum  (ts_port_int_sum_q),
        .now_lat_sum (ts_port_lat_sum_q),
        .ts_en       (unit_in[u].field_en),
        .lat_en      (unit_in[u].lat_en),
        .part        (unit_in[u].part),
        .udp         (unit_in[u].udp),
        .ts_field    (int_field_load[u]),
        .lat_field   (int_lat_load[u]),
        .csum        (int_csum_load[u])
    );

    ppu_dprs_int_sum u_int_keep (
        .ts_base     (unit_q[u].base),
        .ts_base_sum (unit_q[u].sums.base),
        .lat_base    (unit_q[u].lat_base),
        .lat_base_sum(unit_q[u].sums.lat),
        .now         (ts_port_q),
        .now_ts_sum  (ts_port_int_sum_q),
        .now_lat_sum (ts_port_lat_sum_q),
        .ts_en       (unit_q[u].field_en),
        .lat_en      (unit_q[u].lat_en),
        .part        (unit_q[u].part),
        .udp         (unit_q[u].udp),
        .ts_field    (int_field_keep[u]),
        .lat_field   (int_lat_keep[u]),
        .csum        (int_csum_keep[u])
    );
  end

  always_comb begin
    for (int u = 0; u < SEGMENTS; u++) begin
      if (unit_in[u].int_job) begin
        field_in[u] = int_field_in[u];
        csum_in[u]  = int_csum_in[u];
      end else begin
        field_in[u] = ptp_field_in[u];
        csum_in[u]  = ptp_csum_in[u];
      end
      lat_in[u] = int_lat_in[u];

      // Next presented values
      if (load && unit_in[u].int_job) begin
        field_next[u] = int_field_load[u];
        csum_next[u]  = int_csum_load[u];
      end else if (load) begin
        field_next[u] = ptp_field_load[u];
        csum_next[u]  = ptp_csum_load[u];
      end else if (unit_q[u].int_job) begin
        field_next[u] = int_field_keep[u];
        csum_next[u]  = int_csum_keep[u];
      end else begin
        field_next[u] = ptp_field_keep[u];
        csum_next[u]  = ptp_csum_keep[u];
      end
      lat_next[u] = load ? int_lat_load[u] : int_lat_keep[u];
    end
  end

  always_ff @(posedge clk) begin
    field_now <= field_next;
    lat_now   <= lat_next;
    csum_now  <= csum_next;
  end

  // PATCHES IN THE SOP BEAT
  // A beat may end before its last segment, and its last packet then goes
  // on in segment 0 of the next beat, so only bytes of valid segments count.
  // Patches of different packets never share a byte, so their bytes are ORed
  // rather than chained through a priority mux.
  logic [BEAT_BYTES-1:0]                       in_bytes_valid;
  logic [  SEGMENTS-1:0][        POS_W:0]      field_in_start;
  logic [  SEGMENTS-1:0][        POS_W:0]      lat_in_start;
  logic [  SEGMENTS-1:0][        POS_W:0]      csum_in_start;
  logic [  SEGMENTS-1:0][        POS_W:0]      field_now_start;
  logic [  SEGMENTS-1:0][        POS_W:0]      lat_now_start;
  logic [  SEGMENTS-1:0][        POS_W:0]      csum_now_start;
  logic [  SEGMENTS-1:0][ BEAT_BYTES-1:0]      field_in_at;
  logic [  SEGMENTS-1:0][ BEAT_BYTES-1:0]      lat_in_at;
  logic [  SEGMENTS-1:0][ BEAT_BYTES-1:0]      csum_in_at;
  logic [  SEGMENTS-1:0][ BEAT_BYTES-1:0]      field_now_at;
  logic [  SEGMENTS-1:0][ BEAT_BYTES-1:0]      lat_now_at;
  logic [  SEGMENTS-1:0][ BEAT_BYTES-1:0]      csum_now_at;
  logic [  SEGMENTS-1:0][FIELD_BYTES-1:0][7:0] field_in_lane;
  logic [  SEGMENTS-1:0][  LAT_BYTES-1:0][7:0] lat_in_lane;
  logic [  SEGMENTS-1:0][ CSUM_BYTES-1:0][7:0] csum_in_lane;
  logic [  SEGMENTS-1:0][FIELD_BYTES-1:0][7:0] field_now_lane;
  logic [  SEGMENTS-1:0][  LAT_BYTES-1:0][7:0] lat_now_lane;
  logic [  SEGMENTS-1:0][ CSUM_BYTES-1:0][7:0] csum_now_lane;
  logic [BEAT_BYTES-1:0]                       live_in;
  logic [BEAT_BYTES-1:0][            7:0]      live_in_byte;
  logic [BEAT_BYTES-1:0][            7:0]      live_now_byte;

  always_comb begin
    for (int j = 0; j < BEAT_BYTES; j++) in_bytes_valid[j] = in_valid[j/SEGMENT_BYTES];
    for (int u = 0; u < SEGMENTS; u++) begin
      field_in_start[u]  = (POS_W + 1)'(u * SEGMENT_BYTES) + (POS_W + 1)'(unit_in[u].field_pos);
      lat_in_start[u]    = (POS_W + 1)'(u * SEGMENT_BYTES) + (POS_W + 1)'(unit_in[u].lat_pos);
      csum_in_start[u]   = (POS_W + 1)'(u * SEGMENT_BYTES) + (POS_W + 1)'(unit_in[u].csum_pos);
      field_now_start[u] = (POS_W + 1)'(u * SEGMENT_BYTES) + (POS_W + 1)'(unit_q[u].field_pos);
      lat_now_start[u]   = (POS_W + 1)'(u * SEGMENT_BYTES) + (POS_W + 1)'(unit_q[u].lat_pos);
      csum_now_start[u]  = (POS_W + 1)'(u * SEGMENT_BYTES) + (POS_W + 1)'(unit_q[u].csum_pos);
      field_in_at[u]     = span(field_in_start[u], FIELD_BYTES) & in_bytes_valid;
      lat_in_at[u]       = span(lat_in_start[u], LAT_BYTES) & in_bytes_valid;
      csum_in_at[u]      = span(csum_in_start[u], CSUM_BYTES) & in_bytes_valid;
      field_now_at[u]    = span(field_now_start[u], FIELD_BYTES);
      lat_now_at[u]      = span(lat_now_start[u], LAT_BYTES);
      csum_now_at[u]     = span(csum_now_start[u], CSUM_BYTES);
      if (!unit_in[u].en || !unit_in[u].field_en) field_in_at[u] = '0;
      if (!unit_in[u].en || !unit_in[u].lat_en) lat_in_at[u] = '0;
      if (!unit_in[u].en || !unit_in[u].csum_en) csum_in_at[u] = '0;
      if (!stamp[u] || !unit_q[u].field_en) field_now_at[u] = '0;
      if (!stamp[u] || !unit_q[u].lat_en) lat_now_at[u] = '0;
      if (!stamp[u] || !unit_q[u].csum_en) csum_now_at[u] = '0;
      field_in_lane[u]  = lanes8(field_in[u], field_in_start[u][2:0]);
      lat_in_lane[u]    = lanes4(lat_in[u], lat_in_start[u][1:0]);
      csum_in_lane[u]   = lanes2(csum_in[u], csum_in_start[u][0]);
      field_now_lane[u] = lanes8(field_now[u], field_now_start[u][2:0]);
      lat_now_lane[u]   = lanes4(lat_now[u], lat_now_start[u][1:0]);
      csum_now_lane[u]  = lanes2(csum_now[u], csum_now_start[u][0]);
    end
  end

  always_comb begin
    live_in       = '0;
    live_in_byte  = '0;
    live_now_byte = '0;
    for (int u = 0; u < SEGMENTS; u++) begin
      live_in = live_in | field_in_at[u] | lat_in_at[u] | csum_in_at[u];
      for (int j = 0; j < BEAT_BYTES; j++) begin
        live_in_byte[j] = live_in_byte[j] |
            ({8{field_in_at[u][j]}} & field_in_lane[u][j%FIELD_BYTES]) |
            ({8{lat_in_at[u][j]}} & lat_in_lane[u][j%LAT_BYTES]) |
            ({8{csum_in_at[u][j]}} & csum_in_lane[u][j%CSUM_BYTES]);
        live_now_byte[j] = live_now_byte[j] |
            ({8{field_now_at[u][j]}} & field_now_lane[u][j%FIELD_BYTES]) |
            ({8{lat_now_at[u][j]}} & lat_now_lane[u][j%LAT_BYTES]) |
            ({8{csum_now_at[u][j]}} & csum_now_lane[u][j%CSUM_BYTES]);
      end
    end
  end

  // HELD SET
  // Only the last packet of a beat can reach into the next one. At the take
  // of a beat with a SOP, its last packet's presented values become the
  // held set, and a beat loaded in that cycle already reads them. The held
  // packet's segments sent so far place its bytes in each later beat.
  logic  [SEGMENTS-1:0] last_sop;
  held_t                held_fresh;
  logic  [  SENT_W-1:0] sent_fresh;
  logic  [  SENT_W-1:0] in_count;
  logic                 fresh;

  always_comb begin
    last_sop   = '0;
    held_fresh = '0;
    sent_fresh = '0;
    in_count   = '0;
    for (int u = 0; u < SEGMENTS; u++) begin
      if (valid_q[u] && sop_q[u]) last_sop = SEGMENTS'(1) << u;
      in_count = in_count + SENT_W'(in_valid[u]);
    end
    for (int u = 0; u < SEGMENTS; u++) begin
      if (last_sop[u]) begin
        held_fresh.en        = stamp[u];
        held_fresh.field_en  = unit_q[u].field_en;
        held_fresh.lat_en    = unit_q[u].lat_en;
        held_fresh.csum_en   = unit_q[u].csum_en;
        held_fresh.field     = field_q[u];
        held_fresh.lat       = lat_q[u];
        held_fresh.csum      = csum_q[u];
        held_fresh.field_pos = unit_q[u].field_pos;
        held_fresh.lat_pos   = unit_q[u].lat_pos;
        held_fresh.csum_pos  = unit_q[u].csum_pos;
      end
      if (last_sop[u] || sent_fresh != '0) sent_fresh = sent_fresh + SENT_W'(valid_q[u]);
    end
    fresh = tx_ready && (|last_sop);
  end

  // Spill into the beat on offer, for both choices of fresh
  function automatic void spill(
      input held_t held, input logic [SENT_W-1:0] sent, input logic [BEAT_BYTES-1:0] bytes_valid,
      output logic [BEAT_BYTES-1:0] at, output logic [BEAT_BYTES-1:0][7:0] value);
    logic [POS_W:0] sent_bytes;
    logic [POS_W:0] field_start;
    logic [POS_W:0] lat_start;
    logic [POS_W:0] csum_start;
    logic [BEAT_BYTES-1:0] field_at;
    logic [BEAT_BYTES-1:0] lat_at;
    logic [BEAT_BYTES-1:0] csum_at;
    logic [FIELD_BYTES-1:0][7:0] field_lane;
    logic [LAT_BYTES-1:0][7:0] lat_lane;
    logic [CSUM_BYTES-1:0][7:0] csum_lane;
    sent_bytes  = (POS_W + 1)'(sent) * (POS_W + 1)'(SEGMENT_BYTES);
    field_start = (POS_W + 1)'(held.field_pos) - sent_bytes;
    lat_start   = (POS_W + 1)'(held.lat_pos) - sent_bytes;
    csum_start  = (POS_W + 1)'(held.csum_pos) - sent_bytes;
    field_at    = (held.en && held.field_en) ? span(field_start, FIELD_BYTES) & bytes_valid : '0;
    lat_at      = (held.en && held.lat_en) ? span(lat_start, LAT_BYTES) & bytes_valid : '0;
    csum_at     = (held.en && held.csum_en) ? span(csum_start, CSUM_BYTES) & bytes_valid : '0;
    field_lane  = lanes8(held.field, field_start[2:0]);
    lat_lane    = lanes4(held.lat, lat_start[1:0]);
    csum_lane   = lanes2(held.csum, csum_start[0]);
    at          = field_at | lat_at | csum_at;
    value       = '0;
    for (int j = 0; j < BEAT_BYTES; j++) begin
      value[j] = ({8{field_at[j]}} & field_lane[j%FIELD_BYTES]) |
          ({8{lat_at[j]}} & lat_lane[j%LAT_BYTES]) | ({8{csum_at[j]}} & csum_lane[j%CSUM_BYTES]);
    end
  endfunction

  logic [BEAT_BYTES-1:0]      spill_fresh;
  logic [BEAT_BYTES-1:0][7:0] spill_fresh_byte;
  logic [BEAT_BYTES-1:0]      spill_held;
  logic [BEAT_BYTES-1:0][7:0] spill_held_byte;
  logic [BEAT_BYTES-1:0]      spill_in;
  logic [BEAT_BYTES-1:0][7:0] spill_in_byte;

  always_comb begin
    spill(held_fresh, sent_fresh, in_bytes_valid, spill_fresh, spill_fresh_byte);
    spill(held_q, sent_q, in_bytes_valid, spill_held, spill_held_byte);
    spill_in      = fresh ? spill_fresh : spill_held;
    spill_in_byte = fresh ? spill_fresh_byte : spill_held_byte;
  end

  // NEXT DATA
  logic [BEAT_BYTES*8-1:0] load_data;
  logic [BEAT_BYTES*8-1:0] hold_data;

  always_comb begin
    for (int j = 0; j < BEAT_BYTES; j++) begin
      if (live_in[j]) load_data[8*j+:8] = live_in_byte[j];
      else if (spill_in[j]) load_data[8*j+:8] = spill_in_byte[j];
      else load_data[8*j+:8] = in_data[8*j+:8];
      hold_data[8*j+:8] = live_q[j] ? live_now_byte[j] : data_q[8*j+:8];
    end
  end

  // BEAT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      live_q  <= '0;
    end else if (in_ready) begin
      valid_q <= in_valid;
      live_q  <= load ? live_in : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      sop_q   <= in_sop;
      eop_q   <= in_eop;
      bytes_q <= in_bytes;
      err_q   <= in_err;
      port_q  <= in_port;
      data_q  <= load_data;
      unit_q  <= unit_in;
      field_q <= field_in;
      lat_q   <= lat_in;
      csum_q  <= csum_in;
    end else if (!tx_ready) begin
      data_q  <= hold_data;
      field_q <= field_now;
      lat_q   <= lat_now;
      csum_q  <= csum_now;
    end
  end

  function automatic logic [SENT_W-1:0] add_sent(logic [SENT_W-1:0] sent, logic [SENT_W-1:0] more);
    logic [SENT_W:0] total;
    total = (SENT_W + 1)'(sent) + (SENT_W + 1)'(more);
    return total[SENT_W] ? SENT_MAX : total[SENT_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q.en <= 1'b0;
      sent_q    <= SENT_MAX;
    end else if (fresh) begin
      held_q <= held_fresh;
      sent_q <= add_sent(sent_fresh, load ? in_count : '0);
    end else if (load) begin
      sent_q <= add_sent(sent_q, in_count);
    end
  end

  // EGRESS
  assign tx_valid = valid_q;
  assign tx_sop   = sop_q;
  assign tx_eop   = eop_q;
  assign tx_bytes = bytes_q;
  assign tx_err   = err_q;
  assign tx_port  = port_q;
  assign tx_data  = data_q;

  // PTP_MISSED AND INT_MISSED
  always_comb begin
    ptp_missed = '0;
    int_missed = '0;
    for (int u = 0; u < SEGMENTS; u++) begin
      ptp_missed = ptp_missed + COUNT_W'(tx_ready && valid_q[u] && unit_q[u].miss);
      int_missed = int_missed + COUNT_W'(tx_ready && valid_q[u] && unit_q[u].int_miss);
    end
  end

endmodule
