// Slot lengths, offsets and boundaries of a header engine, and the compaction into its new header region.
module ppu_dprs_eng_region
  import ppu_pkg::*;
(
    input logic clk,

    // PROGRAM
    input len_mode_e [1:0][DP_SLOTS-1:0]      slot_len_mode,
    input logic      [1:0][DP_SLOTS-1:0][8:0] slot_len_const,
    input logic      [1:0][DP_SLOTS-1:0][3:0] slot_len_width,
    input logic      [1:0][DP_SLOTS-1:0][2:0] slot_len_shift,
    input logic      [1:0][DP_SLOTS-1:0][8:0] slot_cap,
    input logic      [1:0][DP_SLOTS-1:0][8:0] slot_pos,

    ppu_tmpl_if.dst   tmpl,
    ppu_region_if.src rgn
);

  localparam int SUM_W = 14;  // sums of up to 32 slot lengths
  localparam int SLOT_IDX_W = $clog2(DP_SLOTS);

  typedef logic [SUM_W-1:0] sum_t;

  // LENGTH AND CAPACITY
  // An oversized slot is cut to its capacity. The packet is discarded
  // anyway, and the cut keeps the sums below in range.
  len_mode_e [DP_SLOTS-1:0]      len_mode;
  logic      [DP_SLOTS-1:0][8:0] len_const;
  logic      [DP_SLOTS-1:0][3:0] len_width;
  logic      [DP_SLOTS-1:0][2:0] len_shift;
  logic      [DP_SLOTS-1:0][8:0] cap;

  assign len_mode  = tmpl.bank[1] ? slot_len_mode[1] : slot_len_mode[0];
  assign len_const = tmpl.bank[1] ? slot_len_const[1] : slot_len_const[0];
  assign len_width = tmpl.bank[1] ? slot_len_width[1] : slot_len_width[0];
  assign len_shift = tmpl.bank[1] ? slot_len_shift[1] : slot_len_shift[0];
  assign cap       = tmpl.bank[1] ? slot_cap[1] : slot_cap[0];

  logic [DP_SLOTS-1:0]      emit_q2;
  logic [DP_SLOTS-1:0][8:0] len_q2;
  logic                     over_q2;

  always_ff @(posedge clk) begin
    logic over;
    over = 1'b0;
    for (int k = 0; k < DP_SLOTS; k++) begin
      logic [ 7:0] field;
      logic [ 7:0] width_mask;
      logic [11:0] length;
      width_mask = (len_width[k] >= 4'd8) ? 8'hFF : 8'((9'd1 << len_width[k]) - 9'd1);
      field = (tmpl.field_byte[k] >> len_shift[k]) & width_mask;
      case (len_mode[k])
        LEN_X1:  length = 12'(field) + 12'(len_const[k]);
        LEN_X4:  length = {2'b00, field, 2'b00} + 12'(len_const[k]);
        LEN_X8:  length = {1'b0, field, 3'b000} + 12'(len_const[k]);
        default: length = 12'(len_const[k]);
      endcase
      if (tmpl.emit[k] && length > 12'(cap[k])) begin
        over = 1'b1;
        len_q2[k] <= cap[k];
      end else begin
        len_q2[k] <= tmpl.emit[k] ? length[8:0] : 9'd0;
      end
    end
    emit_q2 <= tmpl.emit;
    over_q2 <= over;
  end

  // SLOT OFFSETS
  // Inclusive prefix sums of the emitted lengths, three levels then two.
  // Only their low HLEN_W bits are kept past stage 4, which is all that a
  // slot start needs.
  sum_t [DP_SLOTS-1:0]             prefix_q3;
  logic [DP_SLOTS-1:0][HLEN_W-1:0] prefix_q4;
  logic [DP_SLOTS-1:0][       8:0] len_q3;
  logic [DP_SLOTS-1:0][       8:0] len_q4;
  logic                            over_q3;

  always_ff @(posedge clk) begin
    sum_t [DP_SLOTS-1:0] acc;
    for (int k = 0; k < DP_SLOTS; k++) begin
      acc[k] = sum_t'(len_q2[k]);
    end
    for (int l = 0; l < 3; l++) begin
      for (int k = DP_SLOTS - 1; k >= (1 << l); k--) begin
        acc[k] = acc[k] + acc[k-(1<<l)];
      end
    end
    prefix_q3 <= acc;
    len_q3    <= len_q2;
    over_q3   <= over_q2;
  end

  logic    [HLEN_W-1:0] hlen_q4;
  dp_err_e              err_q4;

  always_ff @(posedge clk) begin
    sum_t [DP_SLOTS-1:0] acc;
    acc = prefix_q3;
    for (int l = 3; l < SLOT_IDX_W; l++) begin
      for (int k = DP_SLOTS - 1; k >= (1 << l); k--) begin
        acc[k] = acc[k] + acc[k-(1<<l)];
      end
    end
    for (int k = 0; k < DP_SLOTS; k++) begin
      prefix_q4[k] <= HLEN_W'(acc[k]);
    end
    len_q4  <= len_q3;
    hlen_q4 <= HLEN_W'(acc[DP_SLOTS-1]);
    // a region past 512 bytes does not fit the record
    if (tmpl.no_prog) begin
      err_q4 <= DPE_NO_PROG;
    end else if (over_q3 || acc[DP_SLOTS-1] > sum_t'(PHV_BYTES)) begin
      err_q4 <= DPE_CAPACITY;
    end else begin
      err_q4 <= DPE_NONE;
    end
  end

  // SLOT BOUNDARIES
  // Every slot toggles the marker at its first byte and one past its last.
  // Each byte XORs its own hits over all slots from split decodes, which
  // keeps the logic flat instead of a chain of 64 toggles on the vector.
  localparam int ROW_W = 4;
  localparam int ROWS = PHV_BYTES >> ROW_W;
  localparam int COLS = 1 << ROW_W;

  logic [DP_SLOTS-1:0][8:0] pos;
  logic [PHV_BYTES-1:0]     mark_q3;

  assign pos = tmpl.bank[2] ? slot_pos[1] : slot_pos[0];

  always_ff @(posedge clk) begin
    logic [DP_SLOTS-1:0][ROWS-1:0] start_row;
    logic [DP_SLOTS-1:0][COLS-1:0] start_col;
    logic [DP_SLOTS-1:0][ROWS-1:0] end_row;
    logic [DP_SLOTS-1:0][COLS-1:0] end_col;
    for (int k = 0; k < DP_SLOTS; k++) begin
      logic [9:0] last;
      last = 10'(pos[k]) + 10'(len_q2[k]);
      start_row[k] = '0;
      start_col[k] = '0;
      end_row[k] = '0;
      end_col[k] = '0;
      start_row[k][pos[k][8:ROW_W]] = len_q2[k] != 9'd0;
      start_col[k][pos[k][ROW_W-1:0]] = 1'b1;
      end_row[k][last[8:ROW_W]] = len_q2[k] != 9'd0 && !last[9];
      end_col[k][last[ROW_W-1:0]] = 1'b1;
    end
    for (int b = 0; b < PHV_BYTES; b++) begin
      logic toggle;
      toggle = 1'b0;
      for (int k = 0; k < DP_SLOTS; k++) begin
        toggle = toggle ^ (start_row[k][b/COLS] && start_col[k][b%COLS])
                 ^ (end_row[k][b/COLS] && end_col[k][b%COLS]);
      end
      mark_q3[b] <= toggle;
    end
  end

  // COMPACTION
  logic [PHV_W-1:0] region_q8;

  ppu_dprs_cmp u_cmp (
      .clk   (clk),
      .mark  (mark_q3),
      .tmpl  (tmpl.image),
      .region(region_q8)
  );

  // OUTPUTS
  assign rgn.emit   = emit_q2;
  assign rgn.prefix = prefix_q4;
  assign rgn.len    = len_q4;
  assign rgn.hlen   = hlen_q4;
  assign rgn.err    = err_q4;
  assign rgn.region = region_q8;

endmodule
