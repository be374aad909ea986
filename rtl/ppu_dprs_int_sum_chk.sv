// Assertions on the INT fields and checksum sum of one ppu_dprs_int_sum.
module ppu_dprs_int_sum_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        active,  // an INT job whose fields the unit writes
    input logic [63:0] ts_base,
    input logic [15:0] ts_base_sum,
    input logic [63:0] lat_base,
    input logic [15:0] lat_base_sum,
    input logic [63:0] now,
    input logic [15:0] now_ts_sum,
    input logic [15:0] now_lat_sum,
    input logic        ts_en,
    input logic        lat_en,
    input logic [15:0] part,
    input logic        udp,
    input logic [63:0] ts_field,
    input logic [31:0] lat_field,
    input logic [15:0] csum
);

  // Sum of 16-bit words as the integer total folded by (T - 1) mod 65535 + 1
  function automatic logic [15:0] fold(logic [18:0] total);
    fold = (total == '0) ? 16'h0000 : 16'((total - 19'd1) % 19'd65535 + 19'd1);
  endfunction

  function automatic logic [18:0] word_total(logic [63:0] value);
    word_total = 19'(value[15:0]) + 19'(value[31:16]) + 19'(value[47:32]) + 19'(value[63:48]);
  endfunction

  logic        ts_sums_ok;
  logic        lat_sums_ok;
  logic        sums_ok;
  logic [47:0] lat_high;  // (lat_base + now) / 2^16
  logic [63:0] ts_field_exp;
  logic [31:0] lat_field_exp;
  logic [18:0] field_total;
  logic [15:0] csum_fold;
  logic [15:0] csum_exp;

  always_comb begin
    ts_sums_ok = ts_base_sum == fold(word_total({16'h0000, ts_base[63:16]})) &&
        now_ts_sum == fold(word_total({16'h0000, now[63:16]}));
    lat_sums_ok = lat_base_sum == fold(word_total({32'h0000_0000, lat_base[47:16]})) &&
        now_lat_sum == fold(word_total({32'h0000_0000, now[47:16]}));
    sums_ok = (!ts_en || ts_sums_ok) && (!lat_en || lat_sums_ok);

    // Latency below zero reads 0, and at 2^48 or more all ones
    ts_field_exp = (ts_base + now) >> 16;
    lat_high = 48'((lat_base + now) >> 16);
    if (lat_high[47]) lat_field_exp = 32'h0000_0000;
    else if (lat_high[46:32] != '0) lat_field_exp = 32'hFFFF_FFFF;
    else lat_field_exp = lat_high[31:0];

    field_total = (ts_en ? word_total(ts_field_exp) : '0) + (lat_en ? word_total({32'h0000_0000, lat_field_exp}) : '0);
    csum_fold   = fold(19'(part) + field_total);
    csum_exp    = (udp && csum_fold == 16'hFFFF) ? 16'hFFFF : ~csum_fold;
  end

  // WORD SUMS
  // The sums of a field are checked only while it is written, because the
  // unit ignores them otherwise. A PTP job feeds the unit too, and its
  // results are then not used.
  a_sums :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> sums_ok);

  // FIELDS AND CHECKSUM
  a_ts_field :
  assert property (@(posedge clk) disable iff (!rst_n) active && ts_en |-> ts_field == ts_field_exp);

  a_lat_field :
  assert property (@(posedge clk) disable iff (!rst_n) active && lat_en |-> lat_field == lat_field_exp);

  a_csum :
  assert property (@(posedge clk) disable iff (!rst_n) active && sums_ok |-> csum == csum_exp);

endmodule
