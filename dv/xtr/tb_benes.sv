// Benes networks at the extraction and deparser sizes against a software evaluation.
module tb_benes;

  localparam int CYCLES = 3000;
  localparam int NETS   = 4;

  logic clk = 1'b0;
  logic [NETS-1:0] done;
  int checks [NETS];
  int errors [NETS];

  always #1 clk = ~clk;

  // NETWORKS
  benes_check #(.N(64),  .CPS(6),  .CYCLES(CYCLES)) u_xtr_size   (.clk(clk), .done(done[0]), .checks(checks[0]), .errors(errors[0]));
  benes_check #(.N(64),  .CPS(4),  .CYCLES(CYCLES)) u_xtr_four   (.clk(clk), .done(done[1]), .checks(checks[1]), .errors(errors[1]));
  benes_check #(.N(512), .CPS(4),  .CYCLES(CYCLES)) u_dprs_four  (.clk(clk), .done(done[2]), .checks(checks[2]), .errors(errors[2]));
  benes_check #(.N(512), .CPS(17), .CYCLES(CYCLES)) u_dprs_whole (.clk(clk), .done(done[3]), .checks(checks[3]), .errors(errors[3]));

  // END OF TEST
  initial begin
    fork
      wait (&done);
      begin
        repeat (CYCLES + 100) @(posedge clk);
        $fatal(1, "watchdog: the networks did not finish");
      end
    join_any
    for (int i = 0; i < NETS; i++) $display("network %0d: %0d checks, %0d mismatches", i, checks[i], errors[i]);
    if (errors.sum() == 0 && checks.sum() >= NETS * CYCLES) $display("TEST PASSED");
    $finish;
  end

endmodule
