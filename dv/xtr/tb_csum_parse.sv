// Parse-time checksum work against the reference model: IPv4 verify and residue, IPv6, UDP and TCP lengths.
module tb_csum_parse;
  import ppu_pkg::*;
  import xtr_model_pkg::*;

  localparam int CYCLES = 8000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  logic             in_valid;
  logic [LA_W-1:0]  la;
  logic [OFF_W-1:0] off;
  csum_kind_e       kind;
  logic             v4_verify;
  csum_run_t        run_in;
  csum_run_t        run_out;
  logic             v4_bad;

  ppu_csum_parse u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .la        (la),
    .off       (off),
    .kind      (kind),
    .v4_verify (v4_verify),
    .run_in    (run_in),
    .run_out   (run_out),
    .v4_bad    (v4_bad)
  );

  // HEADER BUILDERS
  function automatic void put_word(inout logic [LA_W-1:0] data, input int first_byte, input int unsigned value);
    data[8*first_byte +: 8]     = value[15:8];
    data[8*(first_byte+1) +: 8] = value[7:0];
  endfunction

  function automatic longint unsigned header_sum(input logic [LA_W-1:0] data, input int bytes);
    longint unsigned total = 0;
    for (int b = 0; b < bytes; b += 2) total += la_word(data, b);
    return total;
  endfunction

  // IPv4 header of 4 x ihl bytes with a correct checksum, then corrupted or
  // shaped so that both the checksum field and the rest sum to 0xFFFF.
  task automatic make_ipv4(input int ihl, input int flavour);
    longint unsigned rest;
    int unsigned need;

    la[7:0] = {4'd4, 4'(ihl)};
    put_word(la, 2, $urandom_range(0, 1) ? $urandom_range(4 * ihl, 1500) : $urandom_range(0, 65535));
    put_word(la, 10, 0);
    case (flavour)
      0: put_word(la, 10, comp16(fold(header_sum(la, 4 * ihl))));
      1: begin
        put_word(la, 10, comp16(fold(header_sum(la, 4 * ihl))));
        la[8 * $urandom_range(0, 4 * ihl - 1) + $urandom_range(0, 7)] ^= 1'b1;
      end
      2: begin
        // rest of the header sums to a multiple of 0xFFFF, checksum 0xFFFF
        put_word(la, 12, 0);
        rest = header_sum(la, 4 * ihl) % 65535;
        need = (65535 - rest) % 65535;
        put_word(la, 12, need == 0 ? 16'hffff : need);
        put_word(la, 10, 16'hffff);
      end
      3: put_word(la, 10, 16'hffff);
      default: put_word(la, 10, 0);
    endcase
  endtask

  // STIMULUS
  task automatic randomize_inputs();
    int pick;

    in_valid  = ($urandom_range(0, 4) != 0);
    for (int w = 0; w < LA_W / 32; w++) la[32*w +: 32] = $urandom();
    off       = OFF_W'($urandom_range(0, 256));
    kind      = csum_kind_e'($urandom_range(0, 9) == 0 ? $urandom_range(9, 15) : $urandom_range(0, 8));
    v4_verify = 1'($urandom());
    for (int w = 0; w < ($bits(csum_run_t) + 31) / 32; w++) run_in[32*w +: 32] = $urandom();
    if ($urandom_range(0, 3) == 0) run_in = '0;

    pick = $urandom_range(0, 9);
    if (pick < 6) begin
      make_ipv4(($urandom_range(0, 9) == 0) ? $urandom_range(0, 4) : $urandom_range(5, 15), $urandom_range(0, 4));
      if ($urandom_range(0, 1)) kind = ($urandom_range(0, 1)) ? CK_OUTER_IPV4 : CK_INNER_IPV4;
    end else if (pick < 8) begin
      la[7:0] = {4'd6, la[3:0]};
      if ($urandom_range(0, 1)) kind = ($urandom_range(0, 1)) ? CK_OUTER_IPV6 : CK_INNER_IPV6;
    end else if ($urandom_range(0, 3) == 0) begin
      la = '0;
    end
  endtask

  // CHECK
  csum_run_t expected_run [CSUM_LAT];
  logic      expected_bad [CSUM_LAT];
  int        checks;
  int        errors;
  int        bad_seen;
  bit        done;

  initial begin
    csum_run_t run_now;
    logic      bad_now;
    int        reset_end;

    rst_n = 1'b0;
    randomize_inputs();
    in_valid = 1'b0;
    checks = 0;
    errors = 0;
    bad_seen = 0;
    for (int i = 0; i < CSUM_LAT; i++) begin
      expected_run[i] = 'x;
      expected_bad[i] = 1'b0;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = !(cycle < 2 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2));
      randomize_inputs();
      if (in_valid) begin
        csum_expect(la, int'(off), kind, v4_verify, run_in, run_now, bad_now);
      end else begin
        run_now = run_in;
        bad_now = 1'b0;
      end
      @(posedge clk);
      for (int i = 0; i < CSUM_LAT - 1; i++) begin
        expected_run[i] = expected_run[i+1];
        expected_bad[i] = expected_bad[i+1];
      end
      expected_run[CSUM_LAT-1] = run_now;
      expected_bad[CSUM_LAT-1] = bad_now;
      if (!rst_n) begin
        for (int i = 0; i < CSUM_LAT; i++) expected_bad[i] = 1'b0;
        reset_end = cycle + 1;
      end
      #0.5;
      if (cycle >= CSUM_LAT) begin
        checks++;
        bad_seen += int'(v4_bad === 1'b1);
        if (v4_bad !== expected_bad[0]) begin
          errors++;
          if (errors < 10) $error("cycle %0d: v4_bad %b, expected %b", cycle, v4_bad, expected_bad[0]);
        end
        // the state is datapath and is not checked next to a reset
        if (cycle >= reset_end + CSUM_LAT && run_out !== expected_run[0]) begin
          errors++;
          if (errors < 10) $error("cycle %0d: checksum state mismatch\n  got      %h\n  expected %h", cycle, run_out, expected_run[0]);
        end
      end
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
    $display("checksum parse: %0d cycles checked, %0d with v4_bad, %0d mismatches", checks, bad_seen, errors);
    if (errors == 0 && checks > CYCLES - 10 && bad_seen > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
