// Field extraction against the reference model: constants, stack offsets, masks and header-valid index.
module tb_xtr;
  import ppu_pkg::*;
  import xtr_model_pkg::*;

  localparam int CYCLES = 6000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  logic                in_valid;
  logic [LA_W-1:0]     la;
  xctl_t               xctl;
  logic                hv_en;
  logic [HV_IDX_W-1:0] hv_idx;
  logic [CNT_W-1:0]    vlan_cnt;
  logic [CNT_W-1:0]    mpls_cnt;
  xres_t               res;

  ppu_xtr u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .la       (la),
    .xctl     (xctl),
    .hv_en    (hv_en),
    .hv_idx   (hv_idx),
    .vlan_cnt (vlan_cnt),
    .mpls_cnt (mpls_cnt),
    .res      (res)
  );

  // STIMULUS
  // Small strides and counters are favoured so that most shifts stay inside
  // the slice, and a few push everything out of it.
  task automatic randomize_inputs();
    in_valid = ($urandom_range(0, 3) != 0);
    for (int w = 0; w < LA_W / 32; w++) la[32*w +: 32] = $urandom();
    for (int w = 0; w < XBENES_CTL_W / 32; w++) xctl.benes[32*w +: 32] = $urandom();
    if ($urandom_range(0, 9) == 0) xctl.benes = '0;
    xctl.slice        = SLICE_IDX_W'($urandom());
    xctl.byte_mask    = $urandom();
    xctl.stack_sel    = stack_op_e'($urandom_range(0, 3));
    xctl.stack_stride = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'($urandom_range(0, 4));
    xctl.const_mask   = 4'($urandom());
    xctl.const_pos    = 5'($urandom());
    xctl.const_val    = $urandom();
    hv_en             = 1'($urandom());
    hv_idx            = HV_IDX_W'($urandom());
    vlan_cnt          = ($urandom_range(0, 3) == 0) ? CNT_W'($urandom()) : CNT_W'($urandom_range(0, 3));
    mpls_cnt          = ($urandom_range(0, 3) == 0) ? CNT_W'($urandom()) : CNT_W'($urandom_range(0, 3));
  endtask

  // CHECK
  // expected[i] is the result due i + 1 cycles after the current edge.
  xres_t expected [XTR_LAT];
  int    checks;
  int    errors;
  int    resets_seen;
  bit    done;

  task automatic compare(input int cycle, input xres_t want);
    if (res.valid !== want.valid) begin
      errors++;
      if (errors < 10) $error("cycle %0d: valid %b, expected %b", cycle, res.valid, want.valid);
      return;
    end
    if (!want.valid) return;
    checks++;
    if (res.slice !== want.slice || res.mask !== want.mask || res.data !== want.data
        || res.hv_en !== want.hv_en || res.hv_idx !== want.hv_idx) begin
      errors++;
      if (errors < 10) begin
        $error("cycle %0d: result mismatch slice %0d/%0d mask %h/%h hv %b.%0d/%b.%0d data %h/%h",
               cycle, res.slice, want.slice, res.mask, want.mask, res.hv_en, res.hv_idx,
               want.hv_en, want.hv_idx, res.data, want.data);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    randomize_inputs();
    in_valid = 1'b0;
    for (int i = 0; i < XTR_LAT; i++) expected[i] = '0;
    checks = 0;
    errors = 0;
    resets_seen = 0;

    repeat (3) @(posedge clk);
    #0.5;
    if (res.valid !== 1'b0) begin
      errors++;
      $error("valid is not low in reset");
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // a reset in mid traffic drops every result in flight
      rst_n = !(cycle == 0 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2));
      randomize_inputs();
      @(posedge clk);
      for (int i = 0; i < XTR_LAT - 1; i++) expected[i] = expected[i+1];
      expected[XTR_LAT-1] = in_valid ? xtr_expect(la, xctl, hv_en, hv_idx, vlan_cnt, mpls_cnt) : '0;
      if (!rst_n) begin
        resets_seen++;
        for (int i = 0; i < XTR_LAT; i++) expected[i] = '0;
      end
      #0.5;
      compare(cycle, expected[0]);
    end
    done = 1'b1;
  end

  // END OF TEST
  initial begin
    fork
      wait (done);
      begin
        repeat (CYCLES + 100) @(posedge clk);
        $fatal(1, "watchdog: the test did not finish");
      end
    join_any
    $display("extraction: %0d results checked, %0d mismatches, %0d reset cycles", checks, errors, resets_seen);
    if (errors == 0 && checks > CYCLES / 2) $display("TEST PASSED");
    $finish;
  end

endmodule
