// Order-preserving compaction of the emitted template bytes into the new header region.
module ppu_dprs_cmp
  import ppu_pkg::*;
(
  input  logic                  clk,
  input  logic [PHV_BYTES-1:0]  mark,     // slot boundaries, stage 0
  input  logic [PHV_W-1:0]      tmpl,     // template image, stage 2
  output logic [PHV_W-1:0]      region    // stage 5
);

  localparam int BYTES    = PHV_BYTES;
  localparam int GROUP    = 8;
  localparam int GROUPS   = BYTES / GROUP;
  localparam int SHIFT_W  = $clog2(BYTES);
  localparam int LOG_GRP  = $clog2(GROUPS);
  localparam int EARLY    = 5;            // shift bits resolved in the first cycle

  typedef logic [SHIFT_W-1:0] count_t;

  // KEEP MASK AND LOCAL COUNTS
  // A byte is kept between a slot start and its end marker. Markers of
  // adjacent slots cancel, so the run carries on through them.
  logic [BYTES-1:0]       keep_comb;
  logic [BYTES-1:0]       keep_q;
  logic [BYTES-1:0][2:0]  local_q;       // skipped bytes before this one in its group
  logic [GROUPS-1:0][3:0] group_q;       // skipped bytes in the group

  always_comb begin
    keep_comb = mark;
    for (int l = 0; l < SHIFT_W; l++) begin
      keep_comb = keep_comb ^ (keep_comb << (1 << l));
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [3:0] skipped;
      skipped = '0;
      for (int i = 0; i < GROUP; i++) begin
        local_q[g*GROUP+i] <= skipped[2:0];
        skipped = skipped + 4'(!keep_comb[g*GROUP+i]);
      end
      group_q[g] <= skipped;
    end
    keep_q <= keep_comb;
  end

  // GROUP PREFIX
  // Exclusive prefix over the groups, three levels a cycle.
  count_t [GROUPS-1:0] level_first;
  count_t [GROUPS-1:0] prefix_q;
  count_t [GROUPS-1:0] level_second;
  logic [BYTES-1:0]       keep_q2;
  logic [BYTES-1:0][2:0]  local_q2;

  always_comb begin
    count_t [GROUPS-1:0] acc;
    for (int g = 0; g < GROUPS; g++) begin
      acc[g] = (g == 0) ? '0 : count_t'(group_q[g-1]);
    end
    for (int l = 0; l < 3; l++) begin
      for (int g = GROUPS - 1; g >= (1 << l); g--) begin
        acc[g] = acc[g] + acc[g-(1<<l)];
      end
    end
    level_first = acc;
  end

  always_ff @(posedge clk) begin
    prefix_q <= level_first;
    keep_q2  <= keep_q;
    local_q2 <= local_q;
  end

  always_comb begin
    count_t [GROUPS-1:0] acc;
    acc = prefix_q;
    for (int l = 3; l < LOG_GRP; l++) begin
      for (int g = GROUPS - 1; g >= (1 << l); g--) begin
        acc[g] = acc[g] + acc[g-(1<<l)];
      end
    end
    level_second = acc;
  end

  // SHIFT AMOUNTS
  count_t [BYTES-1:0] shift_q;
  logic [BYTES-1:0]   keep_q3;
  logic [PHV_W-1:0]   tmpl_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < BYTES; t++) begin
      shift_q[t] <= level_second[t/GROUP] + count_t'(local_q2[t]);
    end
    keep_q3 <= keep_q2;
    tmpl_q  <= tmpl;
  end

  // COMPACTION NETWORK
  // Each kept byte moves down by its own count of skipped bytes, one shift
  // bit per column from the least significant. Two kept bytes never meet in
  // a column because both the counts and the positions are in order.
  typedef struct packed {
    logic [7:0]   data;
    count_t       shift;
    logic         valid;
  } elem_t;

  function automatic elem_t [BYTES-1:0] shift_column(elem_t [BYTES-1:0] din, int bit_index);
    elem_t [BYTES-1:0] dout;
    for (int p = 0; p < BYTES; p++) begin
      logic from_above;
      logic stay;
      from_above = 1'b0;
      if (p + (1 << bit_index) < BYTES) begin
        from_above = din[p+(1<<bit_index)].valid && din[p+(1<<bit_index)].shift[bit_index];
      end
      stay = din[p].valid && !din[p].shift[bit_index];
      dout[p] = from_above ? din[p+(1<<bit_index)] : din[p];
      dout[p].valid = from_above || stay;
    end
    return dout;
  endfunction

  elem_t [BYTES-1:0] first_in;
  elem_t [BYTES-1:0] first_out;
  elem_t [BYTES-1:0] middle_q;
  elem_t [BYTES-1:0] second_out;

  always_comb begin
    for (int t = 0; t < BYTES; t++) begin
      first_in[t].data  = tmpl_q[8*t +: 8];
      first_in[t].shift = shift_q[t];
      first_in[t].valid = keep_q3[t];
    end
    first_out = first_in;
    for (int i = 0; i < EARLY; i++) begin
      first_out = shift_column(first_out, i);
    end
  end

  always_ff @(posedge clk) begin
    middle_q <= first_out;
  end

  always_comb begin
    second_out = middle_q;
    for (int i = EARLY; i < SHIFT_W; i++) begin
      second_out = shift_column(second_out, i);
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < BYTES; t++) begin
      region[8*t +: 8] <= second_out[t].valid ? second_out[t].data : 8'h00;
    end
  end

endmodule
