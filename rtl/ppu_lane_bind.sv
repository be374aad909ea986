// Binds the lane checker into every ppu_parser.
bind ppu_parser ppu_lane_chk #(
    .STAGES(STAGES)
) u_lane_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .lane_in (lanes.lane),
    .lane_out(lane_out.lane)
);
