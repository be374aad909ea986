// Return port, the two header engines and the header record queue.
module ppu_dprs_hdr
  import ppu_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  ppu_phv_if.dst                             rtn,
  ppu_hdr_if.src                             hdr,

  // PROGRAM
  input  logic [1:0][DP_BENES_CTL_W-1:0]     benes,
  input  dp_slot_t [1:0][DP_SLOTS-1:0]       slots,
  input  logic                               active,
  input  logic [1:0]                         loaded,
  output logic [1:0]                         bank_busy,

  // EVENTS
  output logic [1:0]                         dp_err,
  output logic [1:0]                         drops
);

  localparam int ENG_LAT = 15;              // input register to record
  localparam int DEPTH   = ENG_LAT + 3;     // record pairs
  localparam int PTR_W   = $clog2(DEPTH);
  localparam int OCC_W   = $clog2(2 * DEPTH + 1);
  localparam int USE_W   = 10;

  // RETURN HANDSHAKE
  logic       accept;
  logic [1:0] take;

  assign accept = rtn.ready && rtn.valid[0];
  assign take   = accept ? {rtn.valid[1], 1'b1} : 2'b00;

  // HEADER ENGINES
  logic [1:0]     eng_valid;
  hdr_rec_t [1:0] eng_rec;

  for (genvar e = 0; e < 2; e++) begin : g_eng
    ppu_dprs_eng u_eng (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (take[e]),
      .in_data    (rtn.data[e]),
      .in_id       (rtn.meta[e].id),
      .in_hv       (rtn.meta[e].hv),
      .in_hv_parse (rtn.meta[e].hv_parse),
      .in_pay_off  (rtn.meta[e].pay_off),
      .in_csum     (rtn.meta[e].csum),
      .in_egr_port (rtn.meta[e].egr_port),
      .in_drop     (rtn.meta[e].drop),
      .in_bank    (active),
      .in_no_prog (!loaded[active]),
      .benes      (benes),
      .slots      (slots),
      .out_valid  (eng_valid[e]),
      .out_rec    (eng_rec[e])
    );
  end

  // RECORD QUEUE
  // Slot 1 of the engines is valid only with slot 0, so each entry holds
  // one accepted pair.
  logic [DEPTH-1:0][1:0] queue_valid;
  hdr_rec_t [DEPTH-1:0][1:0] queue_rec;
  logic [PTR_W-1:0]      wr_ptr;
  logic [PTR_W-1:0]      rd_ptr;
  logic [OCC_W-1:0]      count;
  logic [OCC_W-1:0]      in_flight;
  logic                  push;
  logic                  pop;

  assign push = eng_valid[0];
  assign pop  = hdr.ready && hdr.valid[0];

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && wr_ptr == PTR_W'(i)) begin
        queue_rec[i]   <= eng_rec;
        queue_valid[i] <= eng_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      count     <= '0;
      in_flight <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      count     <= count + OCC_W'(push) - OCC_W'(pop);
      in_flight <= in_flight + OCC_W'(accept) - OCC_W'(push);
    end
  end

  // Head select as an AND-OR over the entries, because DEPTH is not a power
  // of two and an indexed read would leave the unused codes undefined.
  logic [1:0]     head_valid;
  hdr_rec_t [1:0] head_rec;

  always_comb begin
    head_valid = '0;
    head_rec   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (rd_ptr == PTR_W'(i)) begin
        head_valid = head_valid | queue_valid[i];
        head_rec   = head_rec | queue_rec[i];
      end
    end
  end

  assign hdr.valid = (count != '0) ? head_valid : 2'b00;
  assign hdr.rec   = head_rec;

  // Ready promises a queue entry to every pair in the engines, so the
  // engines never stall and a stopped realigner loses nothing.
  logic [OCC_W-1:0] occupancy_next;

  assign occupancy_next = count + in_flight + OCC_W'(accept) - OCC_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rtn.ready <= 1'b0;
    end else begin
      rtn.ready <= occupancy_next < OCC_W'(DEPTH);
    end
  end

  // BANK USE
  logic [1:0][USE_W-1:0] in_use;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        logic [USE_W-1:0] added;
        added = (active == 1'(b)) ? USE_W'(take[0]) + USE_W'(take[1]) : '0;
        in_use[b] <= in_use[b] + added - USE_W'(hdr.bank_done[b]);
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_busy
    assign bank_busy[b] = in_use[b] != '0;
  end

  // EVENTS
  // Drops count at the return, deparse errors once the engine has found them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops  <= '0;
      dp_err <= '0;
    end else begin
      drops  <= 2'(take[0] && rtn.meta[0].drop) + 2'(take[1] && rtn.meta[1].drop);
      dp_err <= 2'(eng_valid[0] && eng_rec[0].err != DPE_NONE && !eng_rec[0].drop)
                + 2'(eng_valid[1] && eng_rec[1].err != DPE_NONE && !eng_rec[1].drop);
    end
  end

endmodule
