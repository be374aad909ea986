// Sum checkers for the PTP and INT sum units of every segment, bound once into ppu_dprs_ptp.
module ppu_dprs_ptp_sums_chk #(
    parameter int SEGMENTS = 4
) (
    input logic clk,
    input logic rst_n
);

  // The unit names resolve upward into the ppu_dprs_ptp instance that this
  // module is bound into, because a bind cannot loop over its generate block.
  for (genvar u = 0; u < SEGMENTS; u++) begin : g_unit_chk
    ppu_dprs_ptp_sum_chk u_in_chk (
        .clk     (clk),
        .rst_n   (rst_n),
        .base    (g_unit[u].u_sum_in.base),
        .base_sum(g_unit[u].u_sum_in.base_sum),
        .now     (g_unit[u].u_sum_in.now),
        .now_sum (g_unit[u].u_sum_in.now_sum),
        .part    (g_unit[u].u_sum_in.part),
        .udp     (g_unit[u].u_sum_in.udp),
        .field   (g_unit[u].u_sum_in.field),
        .csum    (g_unit[u].u_sum_in.csum)
    );

    ppu_dprs_ptp_sum_chk u_load_chk (
        .clk     (clk),
        .rst_n   (rst_n),
        .base    (g_unit[u].u_sum_load.base),
        .base_sum(g_unit[u].u_sum_load.base_sum),
        .now     (g_unit[u].u_sum_load.now),
        .now_sum (g_unit[u].u_sum_load.now_sum),
        .part    (g_unit[u].u_sum_load.part),
        .udp     (g_unit[u].u_sum_load.udp),
        .field   (g_unit[u].u_sum_load.field),
        .csum    (g_unit[u].u_sum_load.csum)
    );

    ppu_dprs_ptp_sum_chk u_keep_chk (
        .clk     (clk),
        .rst_n   (rst_n),
        .base    (g_unit[u].u_sum_keep.base),
        .base_sum(g_unit[u].u_sum_keep.base_sum),
        .now     (g_unit[u].u_sum_keep.now),
        .now_sum (g_unit[u].u_sum_keep.now_sum),
        .part    (g_unit[u].u_sum_keep.part),
        .udp     (g_unit[u].u_sum_keep.udp),
        .field   (g_unit[u].u_sum_keep.field),
        .csum    (g_unit[u].u_sum_keep.csum)
    );

    ppu_dprs_int_sum_chk u_int_in_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .active      (ppu_dprs_ptp.unit_in[u].en && ppu_dprs_ptp.unit_in[u].int_job),
        .ts_base     (g_unit[u].u_int_in.ts_base),
        .ts_base_sum (g_unit[u].u_int_in.ts_base_sum),
        .lat_base    (g_unit[u].u_int_in.lat_base),
        .lat_base_sum(g_unit[u].u_int_in.lat_base_sum),
        .now         (g_unit[u].u_int_in.now),
        .now_ts_sum  (g_unit[u].u_int_in.now_ts_sum),
        .now_lat_sum (g_unit[u].u_int_in.now_lat_sum),
        .ts_en       (g_unit[u].u_int_in.ts_en),
        .lat_en      (g_unit[u].u_int_in.lat_en),
        .part        (g_unit[u].u_int_in.part),
        .udp         (g_unit[u].u_int_in.udp),
        .ts_field    (g_unit[u].u_int_in.ts_field),
        .lat_field   (g_unit[u].u_int_in.lat_field),
        .csum        (g_unit[u].u_int_in.csum)
    );

    ppu_dprs_int_sum_chk u_int_load_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .active      (ppu_dprs_ptp.unit_in[u].en && ppu_dprs_ptp.unit_in[u].int_job),
        .ts_base     (g_unit[u].u_int_load.ts_base),
        .ts_base_sum (g_unit[u].u_int_load.ts_base_sum),
        .lat_base    (g_unit[u].u_int_load.lat_base),
        .lat_base_sum(g_unit[u].u_int_load.lat_base_sum),
        .now         (g_unit[u].u_int_load.now),
        .now_ts_sum  (g_unit[u].u_int_load.now_ts_sum),
        .now_lat_sum (g_unit[u].u_int_load.now_lat_sum),
        .ts_en       (g_unit[u].u_int_load.ts_en),
        .lat_en      (g_unit[u].u_int_load.lat_en),
        .part        (g_unit[u].u_int_load.part),
        .udp         (g_unit[u].u_int_load.udp),
        .ts_field    (g_unit[u].u_int_load.ts_field),
        .lat_field   (g_unit[u].u_int_load.lat_field),
        .csum        (g_unit[u].u_int_load.csum)
    );

    ppu_dprs_int_sum_chk u_int_keep_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .active      (ppu_dprs_ptp.stamp[u] && ppu_dprs_ptp.unit_q[u].int_job),
        .ts_base     (g_unit[u].u_int_keep.ts_base),
        .ts_base_sum (g_unit[u].u_int_keep.ts_base_sum),
        .lat_base    (g_unit[u].u_int_keep.lat_base),
        .lat_base_sum(g_unit[u].u_int_keep.lat_base_sum),
        .now         (g_unit[u].u_int_keep.now),
        .now_ts_sum  (g_unit[u].u_int_keep.now_ts_sum),
        .now_lat_sum (g_unit[u].u_int_keep.now_lat_sum),
        .ts_en       (g_unit[u].u_int_keep.ts_en),
        .lat_en      (g_unit[u].u_int_keep.lat_en),
        .part        (g_unit[u].u_int_keep.part),
        .udp         (g_unit[u].u_int_keep.udp),
        .ts_field    (g_unit[u].u_int_keep.ts_field),
        .lat_field   (g_unit[u].u_int_keep.lat_field),
        .csum        (g_unit[u].u_int_keep.csum)
    );
  end

endmodule
