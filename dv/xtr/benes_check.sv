// Drives one Benes network with random words and controls and checks it against a software evaluation.
module benes_check #(
  parameter int N      = 64,
  parameter int CPS    = 4,
  parameter int CYCLES = 1000
) (
  input  logic clk,
  output logic done,
  output int   checks,
  output int   errors
);

  localparam int LOG_N = $clog2(N);
  localparam int COLS  = 2 * LOG_N - 1;
  localparam int CTL_W = COLS * (N / 2);
  localparam int LAT   = (COLS + CPS - 1) / CPS;

  function automatic logic [N*8-1:0] network(input logic [N*8-1:0] din, input logic [CTL_W-1:0] ctl);
    return xtr_model_pkg::benes_net#(N)::run(din, ctl);
  endfunction

  // NETWORK UNDER TEST
  logic [N*8-1:0]  din;
  logic [CTL_W-1:0] ctl;
  logic [N*8-1:0]  dout;

  ppu_benes #(
    .PORTS          (N),
    .WIDTH          (8),
    .COLS_PER_STAGE (CPS)
  ) u_dut (
    .clk  (clk),
    .din  (din),
    .ctl  (ctl),
    .dout (dout)
  );

  // STIMULUS AND CHECK
  // A new word and control every cycle, so a control bit delayed by the
  // wrong number of cycles meets another word's data.
  initial begin
    logic [N*8-1:0] expect_q [$];
    logic [N*8-1:0] expected;

    done   = 1'b0;
    checks = 0;
    errors = 0;
    for (int cycle = 0; cycle < CYCLES + LAT; cycle++) begin
      for (int w = 0; w < N / 4; w++) din[32*w +: 32] = $urandom();
      for (int w = 0; w < CTL_W / 32; w++) ctl[32*w +: 32] = $urandom();
      if (cycle < 8) ctl = '0;
      else if (cycle < 16) ctl = '1;
      expect_q.push_back(network(din, ctl));
      @(posedge clk);
      #0.5;
      if (cycle >= LAT - 1) begin
        expected = expect_q.pop_front();
        checks++;
        if (dout !== expected) begin
          errors++;
          if (errors < 5) $error("N=%0d, %0d columns a stage, cycle %0d: output mismatch", N, CPS, cycle);
        end
      end
    end
    done = 1'b1;
  end

  // MODEL SELF CHECK
  // Zero control passes straight, and switch 0 of column 0 exchanges ports 0 and N/2.
  initial begin
    logic [N*8-1:0] ramp;
    logic [N*8-1:0] swapped;
    logic [CTL_W-1:0] one;

    for (int p = 0; p < N; p++) ramp[8*p +: 8] = 8'(p);
    swapped = ramp;
    swapped[7:0] = 8'(N / 2);
    swapped[8*(N/2) +: 8] = 8'd0;
    one = '0;
    one[0] = 1'b1;
    if (network(ramp, '0) !== ramp) $error("model: zero control is not the identity");
    if (network(ramp, one) !== swapped) $error("model: column 0 switch 0 does not exchange ports 0 and N/2");
  end

endmodule
