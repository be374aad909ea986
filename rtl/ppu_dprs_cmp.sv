// Order-preserving compaction of the emitted template bytes into the new header region.
module ppu_dprs_cmp
  import ppu_pkg::*;
(
    input  logic                 clk,
    input  logic [PHV_BYTES-1:0] mark,   // slot boundaries, stage 0
    input  logic [    PHV_W-1:0] tmpl,   // template image, stage 2
    output logic [    PHV_W-1:0] region  // stage 5
);

  localparam int BYTES = PHV_BYTES;
  localparam int GROUP = 8;
  localparam int GROUPS = BYTES / GROUP;
  localparam int SHIFT_W = $clog2(BYTES);
  localparam int LOCAL_W = $clog2(GROUP);
  localparam int GROUP_LEVELS = $clog2(GROUPS);
  localparam int SPLIT = 3;  // group prefix levels in the first cycle
  localparam int EARLY = 5;  // shift bits resolved in the first network cycle
  localparam int SCAN_EARLY = 6;  // keep mask scan steps ahead of the first register

  typedef logic [SHIFT_W-1:0] count_t;

  typedef struct packed {
    logic [7:0] data;
    count_t     shift;
    logic       valid;
  } elem_t;

  // One column of the network. Each valid element moves down by 2**bit_index
  // when that bit of its shift is set. Two valid elements never meet in a
  // column because both the shifts and the positions are in order.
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

  // KEEP MASK
  // A byte is kept between a slot start and its end marker. Markers of
  // adjacent slots cancel, so the run carries on through them. The scan is
  // split at the first register to keep the path from the mark input short,
  // because the cycle after the register has time to spare.
  logic [BYTES-1:0] scan_comb;
  logic [BYTES-1:0] scan_q;
  logic [BYTES-1:0] keep;

  always_comb begin
    scan_comb = mark;
    for (int l = 0; l < SCAN_EARLY; l++) begin
      scan_comb = scan_comb ^ (scan_comb << (1 << l));
    end
  end

  always_ff @(posedge clk) begin
    scan_q <= scan_comb;
  end

  always_comb begin
    keep = scan_q;
    for (int l = SCAN_EARLY; l < SHIFT_W; l++) begin
      keep = keep ^ (keep << (1 << l));
    end
  end

  // LOCAL COUNTS AND GROUP PREFIX
  logic   [ BYTES-1:0][LOCAL_W-1:0] local_q;  // skipped bytes below this one in its group
  count_t [GROUPS-1:0]              prefix_q;  // first levels of the exclusive group prefix
  logic   [ BYTES-1:0]              keep_q2;

  always_ff @(posedge clk) begin
    count_t [GROUPS-1:0] skipped;
    count_t [GROUPS-1:0] acc;
    for (int g = 0; g < GROUPS; g++) begin
      skipped[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        local_q[g*GROUP+i] <= LOCAL_W'(skipped[g]);
        skipped[g] = skipped[g] + count_t'(!keep[g*GROUP+i]);
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      acc[g] = (g == 0) ? '0 : skipped[g-1];
    end
    for (int l = 0; l < SPLIT; l++) begin
      for (int g = GROUPS - 1; g >= (1 << l); g--) begin
        acc[g] = acc[g] + acc[g-(1<<l)];
      end
    end
    prefix_q <= acc;
    keep_q2  <= keep;
  end

  // GROUP SHIFTS AND PACKED GROUPS
  // Each group is packed down to its low bytes by the local counts, so the
  // network below moves a whole group by one shift and no byte needs an add.
  count_t [GROUPS-1:0] shift_q;
  logic   [ PHV_W-1:0] packed_data_q;
  logic   [ BYTES-1:0] packed_valid_q;

  always_ff @(posedge clk) begin
    count_t [GROUPS-1:0] acc;
    elem_t  [ BYTES-1:0] group_elem;
    acc = prefix_q;
    for (int l = SPLIT; l < GROUP_LEVELS; l++) begin
      for (int g = GROUPS - 1; g >= (1 << l); g--) begin
        acc[g] = acc[g] + acc[g-(1<<l)];
      end
    end
    shift_q <= acc;

    for (int t = 0; t < BYTES; t++) begin
      group_elem[t].data  = tmpl[8*t+:8];
      group_elem[t].shift = count_t'(local_q[t]);
      group_elem[t].valid = keep_q2[t];
    end
    for (int i = 0; i < LOCAL_W; i++) begin
      group_elem = shift_column(group_elem, i);
    end
    for (int t = 0; t < BYTES; t++) begin
      packed_data_q[8*t+:8] <= group_elem[t].data;
      packed_valid_q[t]     <= group_elem[t].valid;
    end
  end

  // COMPACTION NETWORK
  elem_t [BYTES-1:0] first_out;
  elem_t [BYTES-1:0] middle_q;
  elem_t [BYTES-1:0] second_out;

  always_comb begin
    for (int t = 0; t < BYTES; t++) begin
      first_out[t].data  = packed_data_q[8*t+:8];
      first_out[t].shift = shift_q[t/GROUP];
      first_out[t].valid = packed_valid_q[t];
    end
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
      region[8*t+:8] <= second_out[t].valid ? second_out[t].data : 8'h00;
    end
  end

endmodule
