// Template image of a header engine, with the emit flags and length bytes of its slots.
module ppu_dprs_eng_tmpl
  import ppu_pkg::*;
(
    input logic clk,

    // RETURN, registered here
    input logic [PHV_W-1:0] in_data,
    input logic [ HV_W-1:0] in_hv,
    input logic             in_bank,
    input logic             in_no_prog,

    // PROGRAM
    input logic [1:0][DP_BENES_CTL_W-1:0]               benes,
    input logic [1:0][      DP_SLOTS-1:0]               slot_en,
    input logic [1:0][      DP_SLOTS-1:0][HV_IDX_W-1:0] slot_hv_idx,
    input logic [1:0][      DP_SLOTS-1:0][         8:0] slot_len_byte,

    ppu_tmpl_if.src      tmpl,
    ppu_tmpl_read_if.src read
);

  localparam int HALF = DP_BENES_N / 2;
  localparam int LEVELS = $clog2(DP_BENES_N);

  // BANK AND NO-PROGRAM FLAG
  logic bank_q   [0:4];
  logic no_prog_q[0:3];

  always_ff @(posedge clk) begin
    bank_q[0]    <= in_bank;
    no_prog_q[0] <= in_no_prog;
    for (int s = 1; s <= 4; s++) begin
      bank_q[s] <= bank_q[s-1];
    end
    for (int s = 1; s <= 3; s++) begin
      no_prog_q[s] <= no_prog_q[s-1];
    end
  end

  // INPUT REGISTER
  logic [PHV_W-1:0] phv_q;
  logic [ HV_W-1:0] hv_q;

  always_ff @(posedge clk) begin
    phv_q <= in_data;
    hv_q  <= in_hv;
  end

  // TEMPLATE IMAGE
  // Each column takes its control from the bank that the packet carries, so
  // the 4,352 control bits never travel down the pipeline.
  localparam int PIPE_COLS[6] = '{0, 4, 8, 12, 16, 17};

  function automatic int col_dim(int c);
    return (c < LEVELS) ? (LEVELS - 1 - c) : (c - LEVELS + 1);
  endfunction

  logic [PHV_W-1:0] image[0:5];

  assign image[0] = phv_q;

  for (genvar p = 0; p < 5; p++) begin : g_image
    localparam int FIRST = PIPE_COLS[p];
    localparam int LAST = PIPE_COLS[p+1];

    logic [PHV_W-1:0] col_data[LAST-FIRST+1];

    assign col_data[0] = image[p];

    for (genvar c = FIRST; c < LAST; c++) begin : g_col
      logic [HALF-1:0] ctl;

      assign ctl = bank_q[p] ? benes[1][c*HALF+:HALF] : benes[0][c*HALF+:HALF];

      ppu_benes_col #(
          .PORTS(DP_BENES_N),
          .WIDTH(8),
          .DIMENSION(col_dim(c))
      ) u_col (
          .din (col_data[c-FIRST]),
          .ctl (ctl),
          .dout(col_data[c-FIRST+1])
      );
    end

    always_ff @(posedge clk) begin
      image[p+1] <= col_data[LAST-FIRST];
    end
  end

  // EMIT AND FIELD BYTE
  logic [DP_SLOTS-1:0]               en;
  logic [DP_SLOTS-1:0][HV_IDX_W-1:0] hv_idx;
  logic [DP_SLOTS-1:0][         8:0] len_byte;
  logic [DP_SLOTS-1:0]               emit_q1;
  logic [DP_SLOTS-1:0][         7:0] field_byte_q1;

  assign en       = bank_q[0] ? slot_en[1] : slot_en[0];
  assign hv_idx   = bank_q[0] ? slot_hv_idx[1] : slot_hv_idx[0];
  assign len_byte = bank_q[0] ? slot_len_byte[1] : slot_len_byte[0];

  always_ff @(posedge clk) begin
    for (int k = 0; k < DP_SLOTS; k++) begin
      emit_q1[k]       <= en[k] && hv_q[hv_idx[k]] && !no_prog_q[0];
      field_byte_q1[k] <= phv_q[8*len_byte[k]+:8];
    end
  end

  // TIME FIELDS
  // A field is read from the template image at the slot's programmed
  // position. The shifter takes the high position bits first, so each level
  // keeps only the bytes that the lower bits can still reach.
  function automatic logic [63:0] template_field(logic [PHV_W-1:0] image_in, logic [HLEN_W-1:0] at,
                                                 int bytes);
    logic [2*PHV_BYTES+6:0][7:0] window;
    window = '0;
    for (int i = 0; i < PHV_BYTES; i++) begin
      window[i] = image_in[8*i+:8];
    end
    for (int b = HLEN_W - 1; b >= 0; b--) begin
      for (int i = 0; i < (1 << b) + bytes - 1; i++) begin
        if (at[b]) begin
          window[i] = window[i+(1<<b)];
        end
      end
    end
    return {window[0], window[1], window[2], window[3], window[4], window[5], window[6], window[7]};
  endfunction

  logic [63:0] field_q6;
  logic [31:0] lat_field_q6;

  // The hop latency is the top four bytes of its read.
  always_ff @(posedge clk) begin
    field_q6     <= template_field(image[5], read.at, INT_TS_BYTES);
    lat_field_q6 <= 32'(template_field(image[5], read.lat_at, INT_LAT_BYTES) >> 32);
  end

  // OUTPUTS
  assign tmpl.emit       = emit_q1;
  assign tmpl.field_byte = field_byte_q1;
  assign tmpl.bank       = {bank_q[2], bank_q[1]};
  assign tmpl.no_prog    = no_prog_q[3];
  assign tmpl.image      = image[5];

  assign read.pick_bank  = bank_q[2];
  assign read.bank       = bank_q[4];
  assign read.field      = field_q6;
  assign read.lat_field  = lat_field_q6;

endmodule
