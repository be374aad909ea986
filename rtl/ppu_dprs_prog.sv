// Deparse programs of both banks with their register write and read ports.
module ppu_dprs_prog
  import ppu_pkg::*;
(
    input logic clk,
    ppu_dcfg_if.dprs dcfg,
    output logic [1:0][DP_BENES_CTL_W-1:0] benes,
    output dp_slot_t [1:0][DP_SLOTS-1:0] slots
);

  localparam int SLOT_BASE = DP_BENES_WORDS;
  localparam int HIGH_W = DP_SLOT_W - 32;

  // PROGRAM STORAGE
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar w = 0; w < DP_BENES_WORDS; w++) begin : g_benes_word
      always_ff @(posedge clk) begin
        if (dcfg.we && dcfg.wbank == 1'(b) && dcfg.waddr == DP_ADDR_W'(w)) begin
          benes[b][32*w+:32] <= dcfg.wdata;
        end
      end
    end

    for (genvar k = 0; k < DP_SLOTS; k++) begin : g_slot
      always_ff @(posedge clk) begin
        if (dcfg.we && dcfg.wbank == 1'(b)) begin
          if (dcfg.waddr == DP_ADDR_W'(SLOT_BASE + 2 * k)) begin
            slots[b][k][31:0] <= dcfg.wdata;
          end
          if (dcfg.waddr == DP_ADDR_W'(SLOT_BASE + 2 * k + 1)) begin
            slots[b][k][DP_SLOT_W-1:32] <= dcfg.wdata[HIGH_W-1:0];
          end
        end
      end
    end
  end

  // READ PORT
  logic [DP_BANK_WORDS-1:0][31:0] read_words;

  for (genvar w = 0; w < DP_BENES_WORDS; w++) begin : g_read_benes
    assign read_words[w] = benes[dcfg.rbank][32*w+:32];
  end

  for (genvar k = 0; k < DP_SLOTS; k++) begin : g_read_slot
    assign read_words[SLOT_BASE+2*k]   = slots[dcfg.rbank][k][31:0];
    assign read_words[SLOT_BASE+2*k+1] = 32'(slots[dcfg.rbank][k][DP_SLOT_W-1:32]);
  end

  always_ff @(posedge clk) begin
    if (dcfg.re) begin
      dcfg.rdata <= (32'(dcfg.raddr) < DP_BANK_WORDS) ? read_words[dcfg.raddr] : '0;
    end
  end

endmodule
