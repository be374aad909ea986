// PHV assembly for both lanes, with the readback return and the PHV event counts.
module ppu_phv
  import ppu_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          ppu_lane_out_if.dst lane_out,
          ppu_phv_if.src      phv,
          ppu_rdbk_if.src     rdbk,
          ppu_evt_if.phv      evt
);

  // LANES
  for (genvar k = 0; k < 2; k++) begin : g_lane
    ppu_phv_lane u_lane (
        .clk  (clk),
        .rst_n(rst_n),
        .lane (lane_out.lane[k]),
        .valid(phv.valid[k]),
        .data (phv.data[k]),
        .meta (phv.meta[k])
    );
  end

  // The PHV output has no backpressure.
  logic unused_ready;

  assign unused_ready = phv.ready;

  // READBACK
  slot_t lane0_slot;

  assign lane0_slot = lane_out.lane[0].data[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    rdbk.slot <= lane0_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rdbk.valid <= 1'b0;
    else rdbk.valid <= lane_out.lane[0].slot && lane0_slot.op == SLOT_READBACK;
  end

  // EVENTS
  always_comb begin
    evt.phvs_out = 2'(phv.valid[0]) + 2'(phv.valid[1]);
    for (int n = 0; n < ERR_CLASSES; n++) begin
      evt.err_class[n] = 2'(phv.valid[0] && phv.meta[0].err_flags[n])
                       + 2'(phv.valid[1] && phv.meta[1].err_flags[n]);
    end
  end

endmodule
