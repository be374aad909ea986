// Two-beat skid buffer between the realigner pipeline and the egress bus.
module ppu_dprs_rlgn_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,       // no push this cycle
    output logic             valid,
    output logic [WIDTH-1:0] data,
    input  logic             ready
);

  logic [1:0][WIDTH-1:0] entry_q;
  logic                  wr_q;
  logic                  rd_q;
  logic [1:0]            count_q;
  logic                  pop;

  // HEAD AND ROOM
  // Room is judged before this cycle's pop, so full never depends on ready.
  assign pop   = ready && (count_q != '0);
  assign full  = (count_q == 2'd2);
  assign valid = (count_q != '0);
  assign data  = entry_q[rd_q];

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q    <= 1'b0;
      rd_q    <= 1'b0;
      count_q <= '0;
    end else begin
      if (push) wr_q <= ~wr_q;
      if (pop) rd_q <= ~rd_q;
      count_q <= count_q + 2'(push) - 2'(pop);
    end
  end

  // ENTRIES
  always_ff @(posedge clk) begin
    if (push) entry_q[wr_q] <= push_data;
  end

endmodule
