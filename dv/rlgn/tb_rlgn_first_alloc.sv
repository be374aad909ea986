// Pairing queue depth at the first allocation after reset, read inside the RTL realigner bench.
module tb_rlgn_first_alloc #(
    parameter int RECORDS = 8,
    parameter int PAIRS   = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic [RECORDS:1]   record_have_q,
    input logic [  PAIRS-1:0] alloc_valid
);

  bit first_done;

  // The bench's single-record phases must find exactly one record queued,
  // which confirms from inside what the bench infers from the ports.
  always @(posedge clk) begin
    if (!rst_n) begin
      first_done <= 1'b0;
    end else if (!first_done && |alloc_valid) begin
      first_done <= 1'b1;
      if (tb_rlgn.single_case != 0) begin
        $display("pairing queue at the first allocation: %0d records, %0d jobs allocated",
                 $countones(record_have_q), $countones(alloc_valid));
        if (record_have_q !== RECORDS'(1) || alloc_valid !== PAIRS'(1)) begin
          $error("pairing queue thermometer %b and allocation %b at the first allocation, expected one record and one job",
                 record_have_q, alloc_valid);
        end
      end
    end
  end

endmodule

bind ppu_dprs_pair tb_rlgn_first_alloc #(
    .RECORDS(RECORDS),
    .PAIRS  (PAIRS)
) u_first_alloc (
    .clk          (clk),
    .rst_n        (rst_n),
    .record_have_q(record_have_q),
    .alloc_valid  (alloc_valid)
);
