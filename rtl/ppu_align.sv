// Window shifter that registers the 64-byte lookahead at the current offset.
module ppu_align
  import ppu_pkg::*;
(
    input  logic                clk,
    input  logic [   WIN_W-1:0] win,
    input  logic [  WLEN_W-1:0] wlen,
    input  logic [   OFF_W-1:0] off,
    output logic [    LA_W-1:0] la,
    output logic [LA_BYTES-1:0] la_valid
);

  logic        [   WIN_W-1:0] shifted;
  logic signed [   OFF_W+1:0] room;
  logic        [LA_BYTES-1:0] byte_ok;
  logic        [    LA_W-1:0] la_d;

  // SHIFT
  // An offset of 256 shifts everything out.
  assign shifted = win >> {off, 3'b000};

  // WINDOW BOUND
  assign room = $signed({2'b00, wlen}) - $signed({2'b00, off});

  always_comb begin
    for (int i = 0; i < LA_BYTES; i++) begin
      byte_ok[i]   = room > (OFF_W + 2)'(i);
      la_d[8*i+:8] = byte_ok[i] ? shifted[8*i+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk) begin
    la       <= la_d;
    la_valid <= byte_ok;
  end

endmodule
