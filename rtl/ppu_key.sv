// Key builder that compacts the selected lookahead bits into the lookup key.
module ppu_key
  import ppu_pkg::*;
(
    input  logic                 clk,
    input  logic  [    LA_W-1:0] la,
    input  logic  [LA_BYTES-1:0] la_valid,
    input  kctl_t                kctl,
    output logic  [   KEY_W-1:0] key,
    output logic                 overrun
);

  localparam int COLUMNS = $clog2(IBFLY_N);
  localparam int HALF = IBFLY_N / 2;

  logic [KBYTES*8-1:0]              picked;
  logic [  KBYTES-1:0]              byte_bad;
  logic [   COLUMNS:0][IBFLY_N-1:0] column;

  // BYTE PICK
  always_comb begin
    for (int k = 0; k < KBYTES; k++) begin
      picked[8*k+:8] = kctl.byte_use[k] ? la[8*kctl.byte_sel[k]+:8] : 8'h00;
      byte_bad[k]    = kctl.byte_use[k] && !la_valid[kctl.byte_sel[k]];
    end
  end

  // INVERSE BUTTERFLY
  // Column c exchanges ports that differ in bit c, column 0 first.
  assign column[0] = picked;

  for (genvar c = 0; c < COLUMNS; c++) begin : g_column
    for (genvar j = 0; j < HALF; j++) begin : g_switch
      localparam int LOWER = ((j >> c) << (c + 1)) | (j & ((1 << c) - 1));
      localparam int UPPER = LOWER + (1 << c);
      logic swap;
      assign swap = kctl.ibfly[c*HALF+j];
      assign column[c+1][LOWER] = swap ? column[c][UPPER] : column[c][LOWER];
      assign column[c+1][UPPER] = swap ? column[c][LOWER] : column[c][UPPER];
    end
  end

  always_ff @(posedge clk) begin
    key     <= column[COLUMNS][KEY_W-1:0];
    overrun <= |byte_bad;
  end

endmodule
