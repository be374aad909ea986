// Checksum and time job preparation of a header engine, and the record it hands on.
module ppu_dprs_eng_csum
  import ppu_pkg::*;
#(
    parameter int LATENCY = 13  // stages after the input register
) (
    input logic clk,
    input logic rst_n,

    // RETURN, registered here
    input logic                    in_valid,
    input logic       [  ID_W-1:0] in_id,
    input logic       [  HV_W-1:0] in_hv_parse,
    input logic       [ OFF_W-1:0] in_pay_off,
    input csum_meta_t              in_csum,
    input logic       [PORT_W-1:0] in_egr_port,
    input logic                    in_drop,
    input logic       [  TS_W-1:0] in_ts,
    input logic                    in_ptp,
    input logic                    in_int_md,

    // TIME REGISTERS, taken with the return
    input logic [      TS_W-1:0] ptp_delay,
    input logic [  PTP_BT_W-1:0] ptp_byte_time,
    input logic [TS_DELAY_W-1:0] ts_egress_delay,

    // PROGRAM
    input csum_kind_e [1:0][DP_SLOTS-1:0]               slot_csum_kind,
    input logic       [1:0][DP_SLOTS-1:0][HV_IDX_W-1:0] slot_hv_idx,
    input logic       [1:0][DP_SLOTS-1:0][         8:0] slot_pos,

    ppu_tmpl_read_if.dst read,
    ppu_region_if.dst    rgn,

    output logic region_valid,

    // RECORD
    output logic                              out_valid,
    output logic     [  ID_W-1:0]             out_id,
    output logic     [PORT_W-1:0]             out_egr_port,
    output logic                              out_drop,
    output logic                              out_bank,
    output dp_err_e                           out_err,
    output logic     [ OFF_W-1:0]             out_hlen_old,
    output logic     [HLEN_W-1:0]             out_hlen_new,
    output logic     [ ROLES-1:0]             out_patch_act,
    output logic     [ ROLES-1:0][HLEN_W-1:0] out_patch_pos,
    output logic     [ ROLES-1:0][      15:0] out_patch_value,
    output ptp_job_t                          out_ptp
);

  localparam int SLOT_IDX_W = $clog2(DP_SLOTS);

  // Checksum units picked from the program, outer level first
  localparam int UNIT_IPV4 = 0;
  localparam int UNIT_L4 = 2;
  localparam int UNIT_PSEUDO = 4;
  localparam int UNIT_PTP = 6;
  localparam int UNIT_LAT = 7;
  localparam int UNIT_TS = 8;
  localparam int UNITS = 9;

  typedef struct packed {
    logic              valid;
    logic              ptp;
    logic              int_md;
    logic              drop;
    logic [PORT_W-1:0] egr_port;
    logic [ID_W-1:0]   id;
    logic [OFF_W-1:0]  pay_off;
  } carry_t;

  // The checksum words leave ppu_csum_upd at stage 13, so the record can
  // be neither shorter nor longer.
  if (LATENCY != 13) begin : g_latency
    $error("LATENCY is %0d, and the checksum words are ready at stage 13", LATENCY);
  end

  // CONTROL PIPELINE
  // The bank rides in the template unit up to stage 4.
  carry_t [LATENCY:0] carry;
  logic               bank_q[5:LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry[0].valid <= 1'b0;
    end else begin
      carry[0].valid <= in_valid;
    end
    carry[0].ptp      <= in_ptp;
    carry[0].int_md   <= in_int_md;
    carry[0].drop     <= in_drop;
    carry[0].egr_port <= in_egr_port;
    carry[0].id       <= in_id;
    carry[0].pay_off  <= in_pay_off;
  end

  for (genvar s = 1; s <= LATENCY; s++) begin : g_carry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        carry[s].valid <= 1'b0;
      end else begin
        carry[s].valid <= carry[s-1].valid;
      end
      carry[s].ptp      <= carry[s-1].ptp;
      carry[s].int_md   <= carry[s-1].int_md;
      carry[s].drop     <= carry[s-1].drop;
      carry[s].egr_port <= carry[s-1].egr_port;
      carry[s].id       <= carry[s-1].id;
      carry[s].pay_off  <= carry[s-1].pay_off;
    end
  end

  always_ff @(posedge clk) begin
    bank_q[5] <= read.bank;
    for (int s = 6; s <= LATENCY; s++) begin
      bank_q[s] <= bank_q[s-1];
    end
  end

  // INPUT REGISTER
  logic       [ HV_W-1:0]       hv_parse_q [1:4];
  csum_meta_t                   csum_q     [1:4];
  logic       [ HV_W-1:0]       hv_parse_in;
  csum_meta_t                   csum_in;
  logic       [ROLES-1:0][15:0] role_sum_q4;  // parse-time role values at stage 4

  always_ff @(posedge clk) begin
    hv_parse_in   <= in_hv_parse;
    csum_in       <= in_csum;
    hv_parse_q[1] <= hv_parse_in;
    csum_q[1]     <= csum_in;
    for (int s = 2; s <= 4; s++) begin
      hv_parse_q[s] <= hv_parse_q[s-1];
      csum_q[s]     <= csum_q[s-1];
    end
  end

  assign role_sum_q4 = csum_q[4].sum;

  // SLOT FIELDS
  csum_kind_e [DP_SLOTS-1:0]               pick_kind;  // stage 2
  csum_kind_e [DP_SLOTS-1:0]               csum_kind;  // stage 4
  logic       [DP_SLOTS-1:0][HV_IDX_W-1:0] hv_idx;
  logic       [DP_SLOTS-1:0][         8:0] pos;

  assign pick_kind = read.pick_bank ? slot_csum_kind[1] : slot_csum_kind[0];
  assign csum_kind = read.bank ? slot_csum_kind[1] : slot_csum_kind[0];
  assign hv_idx    = read.bank ? slot_hv_idx[1] : slot_hv_idx[0];
  assign pos       = read.bank ? slot_pos[1] : slot_pos[0];

  // CHECKSUM SLOTS
  // The first emitted slot of each kind serves its role.
  function automatic logic kind_match(int unit, csum_kind_e kind);
    case (unit)
      UNIT_IPV4:       return kind == CK_OUTER_IPV4;
      UNIT_IPV4 + 1:   return kind == CK_INNER_IPV4;
      UNIT_L4:         return kind == CK_OUTER_UDP || kind == CK_OUTER_TCP;
      UNIT_L4 + 1:     return kind == CK_INNER_UDP || kind == CK_INNER_TCP;
      UNIT_PSEUDO:     return kind == CK_OUTER_IPV4 || kind == CK_OUTER_IPV6;
      UNIT_PSEUDO + 1: return kind == CK_INNER_IPV4 || kind == CK_INNER_IPV6;
      UNIT_LAT:        return kind == CK_INT_LAT;
      UNIT_TS:         return kind == CK_INT_TS;
      default:         return kind == CK_PTP;
    endcase
  endfunction

  logic [UNITS-1:0]                 found_q3;
  logic [UNITS-1:0][SLOT_IDX_W-1:0] pick_q3;
  logic [UNITS-1:0]                 found_q4;
  logic [UNITS-1:0][SLOT_IDX_W-1:0] pick_q4;

  always_ff @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      logic                  found;
      logic [SLOT_IDX_W-1:0] pick;
      found = 1'b0;
      pick  = '0;
      for (int k = DP_SLOTS - 1; k >= 0; k--) begin
        if (rgn.emit[k] && kind_match(u, pick_kind[k])) begin
          found = 1'b1;
          pick  = SLOT_IDX_W'(k);
        end
      end
      found_q3[u] <= found;
      pick_q3[u]  <= pick;
    end
    found_q4 <= found_q3;
    pick_q4  <= pick_q3;
  end

  // CHECKSUM POSITIONS
  logic    [HLEN_W-1:0]             hlen_q      [      5:7];
  logic    [       1:0]             v4_act_q    [      5:7];
  logic    [       1:0][HLEN_W-1:0] v4_start_q  [      5:7];
  logic    [       1:0][       8:0] v4_len_q    [      5:7];
  logic    [       1:0]             v4_update_q [      5:7];
  logic    [       1:0][      15:0] v4_residue_q[      5:7];
  logic    [       1:0]             l4_act_q    [      5:7];
  logic    [       1:0][HLEN_W-1:0] l4_start_q  [      5:7];
  logic    [       1:0]             l4_udp_q    [      5:7];
  logic    [       1:0][      15:0] l4_len_q    [      5:7];
  logic    [       1:0][      15:0] l4_body_q   [      5:7];
  logic    [       1:0]             ps_act_q    [      5:7];
  logic    [       1:0][HLEN_W-1:0] ps_start_q  [      5:7];
  logic    [       1:0]             ps_v6_q     [      5:7];
  dp_err_e                          err_q       [5:LATENCY];

  // The prefix sums arrive cut to HLEN_W bits, and a start needs no more.
  function automatic logic [HLEN_W-1:0] slot_start(
      logic [DP_SLOTS-1:0][HLEN_W-1:0] prefix, logic [DP_SLOTS-1:0][8:0] len,
      logic [SLOT_IDX_W-1:0] k);
    return prefix[k] - HLEN_W'(len[k]);
  endfunction

  always_ff @(posedge clk) begin
    for (int v = 0; v < 2; v++) begin
      logic [SLOT_IDX_W-1:0] ipv4_slot;
      logic [SLOT_IDX_W-1:0] l4_slot;
      logic [SLOT_IDX_W-1:0] pseudo_slot;
      logic                  udp;
      logic [      HLEN_W:0] word_end;
      ipv4_slot = pick_q4[UNIT_IPV4+v];
      l4_slot = pick_q4[UNIT_L4+v];
      pseudo_slot = pick_q4[UNIT_PSEUDO+v];

      v4_act_q[5][v] <= found_q4[UNIT_IPV4+v] && rgn.len[ipv4_slot] >= 9'd12;
      v4_start_q[5][v] <= slot_start(rgn.prefix, rgn.len, ipv4_slot);
      v4_len_q[5][v] <= rgn.len[ipv4_slot];
      v4_update_q[5][v]  <= hv_parse_q[4][hv_idx[ipv4_slot]] && csum_q[4].valid[ROLE_OUTER_IPV4+v];
      v4_residue_q[5][v] <= role_sum_q4[ROLE_OUTER_IPV4+v];

      udp = csum_kind[l4_slot] == CK_OUTER_UDP || csum_kind[l4_slot] == CK_INNER_UDP;
      word_end = (HLEN_W + 1)'(slot_start(rgn.prefix, rgn.len, l4_slot)) + (udp ? 11'd8 : 11'd18);
      l4_act_q[5][v]   <= found_q4[UNIT_L4+v] && hv_parse_q[4][hv_idx[l4_slot]]
                          && csum_q[4].valid[ROLE_OUTER_L4+v] && word_end <= (HLEN_W+1)'(rgn.hlen);
      l4_start_q[5][v] <= slot_start(rgn.prefix, rgn.len, l4_slot);
      l4_udp_q[5][v] <= udp;
      l4_len_q[5][v] <= csum_q[4].l4len[v];
      l4_body_q[5][v] <= role_sum_q4[ROLE_OUTER_L4+v];

      ps_act_q[5][v] <= found_q4[UNIT_PSEUDO+v];
      ps_start_q[5][v] <= slot_start(rgn.prefix, rgn.len, pseudo_slot);
      ps_v6_q[5][v]    <= csum_kind[pseudo_slot] == CK_OUTER_IPV6
                          || csum_kind[pseudo_slot] == CK_INNER_IPV6;
    end
    hlen_q[5] <= rgn.hlen;
    err_q[5]  <= rgn.err;

    for (int s = 6; s <= 7; s++) begin
      hlen_q[s]       <= hlen_q[s-1];
      v4_act_q[s]     <= v4_act_q[s-1];
      v4_start_q[s]   <= v4_start_q[s-1];
      v4_len_q[s]     <= v4_len_q[s-1];
      v4_update_q[s]  <= v4_update_q[s-1];
      v4_residue_q[s] <= v4_residue_q[s-1];
      l4_act_q[s]     <= l4_act_q[s-1];
      l4_start_q[s]   <= l4_start_q[s-1];
      l4_udp_q[s]     <= l4_udp_q[s-1];
      l4_len_q[s]     <= l4_len_q[s-1];
      l4_body_q[s]    <= l4_body_q[s-1];
      ps_act_q[s]     <= ps_act_q[s-1];
      ps_start_q[s]   <= ps_start_q[s-1];
      ps_v6_q[s]      <= ps_v6_q[s-1];
    end
    for (int s = 6; s <= LATENCY; s++) begin
      err_q[s] <= err_q[s-1];
    end
  end

  logic [HLEN_W-1:0] hlen_late[8:LATENCY];

  always_ff @(posedge clk) begin
    hlen_late[8] <= hlen_q[7];
    for (int s = 9; s <= LATENCY; s++) begin
      hlen_late[s] <= hlen_late[s-1];
    end
  end

  // PTP TIMES
  // The receive time and PTP_DELAY are taken with the return, and their
  // difference waits for the correctionField. The 64-bit adds here and
  // below take two cycles, a half each, because one cycle does not hold a
  // 64-bit carry chain.
  localparam int TS_HALF = TS_W / 2;

  logic [   TS_W-1:0] ts_q;
  logic [   TS_W-1:0] delay_q;
  logic [  TS_HALF:0] offset_low_q1;  // with its carry
  logic [TS_HALF-1:0] delay_high_q1;
  logic [TS_HALF-1:0] ts_high_inv_q1;
  logic [   TS_W-1:0] offset_q[2:6];  // PTP_DELAY - receive time
  logic [PTP_BT_W-1:0] byte_time_in[0:5];
  logic [TS_DELAY_W-1:0] egress_delay_q[0:7];

  always_ff @(posedge clk) begin
    ts_q <= in_ts;
    delay_q <= ptp_delay;
    byte_time_in[0] <= ptp_byte_time;
    egress_delay_q[0] <= ts_egress_delay;
    for (int s = 1; s <= 7; s++) begin
      egress_delay_q[s] <= egress_delay_q[s-1];
    end
    offset_low_q1 <= {1'b0, delay_q[TS_HALF-1:0]} + {1'b0, ~ts_q[TS_HALF-1:0]} + (TS_HALF + 1)'(1);
    delay_high_q1 <= delay_q[TS_W-1:TS_HALF];
    ts_high_inv_q1 <= ~ts_q[TS_W-1:TS_HALF];
    offset_q[2] <= {
      delay_high_q1 + ts_high_inv_q1 + TS_HALF'(offset_low_q1[TS_HALF]), offset_low_q1[TS_HALF-1:0]
    };
    for (int s = 3; s <= 6; s++) begin
      offset_q[s] <= offset_q[s-1];
    end
    for (int s = 1; s <= 5; s++) begin
      byte_time_in[s] <= byte_time_in[s-1];
    end
  end

  // TIME FIELD SLOTS
  // A return with both ptp and int_md set gets the PTP job alone. Every
  // position is taken for both jobs and picked by the job afterwards, which
  // keeps the slot compare off the position adders.
  typedef struct packed {
    job_kind_e         kind;
    logic              en;
    logic              miss;
    logic              int_miss;
    logic [HLEN_W-1:0] field_pos;
    logic              field_en;
    logic [HLEN_W-1:0] lat_pos;
    logic              lat_en;
    logic              csum_en;
    logic              csum_inner;
    logic              csum_udp;
    logic [HLEN_W-1:0] csum_pos;
  } job_ctl_t;

  logic                  int_job_q5;
  logic                  field_en_q5;
  logic                  lat_en_q5;
  logic                  ptp_miss_q5;
  logic                  int_miss_q5;
  logic     [HLEN_W-1:0] field_pos_q5;
  logic     [HLEN_W-1:0] lat_pos_q5;
  logic     [HLEN_W-1:0] field_at_q5;  // template byte of the field
  logic     [HLEN_W-1:0] lat_at_q5;
  logic     [       1:0] l4_ahead_q5;  // L4 role slot comes before every written field
  job_ctl_t              job_q                                                  [6:LATENCY];

  always_ff @(posedge clk) begin
    logic [SLOT_IDX_W-1:0] ptp_slot;
    logic [SLOT_IDX_W-1:0] lat_slot;
    logic [SLOT_IDX_W-1:0] ts_slot;
    logic                  kept;
    logic                  ptp_usable;
    logic                  lat_usable;
    logic                  ts_usable;
    logic                  lat_short;
    logic                  ts_short;
    logic                  int_wanted;
    logic                  lat_on;
    logic                  ts_on;
    ptp_slot   = pick_q4[UNIT_PTP];
    lat_slot   = pick_q4[UNIT_LAT];
    ts_slot    = pick_q4[UNIT_TS];
    kept       = !carry[4].drop && rgn.err == DPE_NONE;
    ptp_usable = found_q4[UNIT_PTP] && rgn.len[ptp_slot] >= 9'(PTP_MIN_SLOT);
    lat_usable = found_q4[UNIT_LAT] && rgn.len[lat_slot] >= 9'(INT_LAT_BYTES);
    ts_usable  = found_q4[UNIT_TS] && rgn.len[ts_slot] >= 9'(INT_TS_BYTES);
    lat_short  = found_q4[UNIT_LAT] && !lat_usable;
    ts_short   = found_q4[UNIT_TS] && !ts_usable;
    int_wanted = kept && carry[4].int_md && !carry[4].ptp;
    lat_on     = int_wanted && lat_usable;
    ts_on      = int_wanted && ts_usable;

    int_job_q5   <= lat_on || ts_on;
    field_en_q5  <= (kept && carry[4].ptp && ptp_usable) || ts_on;
    lat_en_q5    <= lat_on;
    ptp_miss_q5  <= kept && carry[4].ptp && !ptp_usable;
    int_miss_q5  <= kept && carry[4].int_md
                    && (carry[4].ptp || !(found_q4[UNIT_LAT] || found_q4[UNIT_TS])
                        || lat_short || ts_short);
    field_pos_q5 <= carry[4].ptp ? slot_start(rgn.prefix, rgn.len, ptp_slot) + HLEN_W'(PTP_FIELD_OFF)
                                 : slot_start(rgn.prefix, rgn.len, ts_slot);
    lat_pos_q5   <= slot_start(rgn.prefix, rgn.len, lat_slot);
    field_at_q5  <= carry[4].ptp ? HLEN_W'(pos[ptp_slot]) + HLEN_W'(PTP_FIELD_OFF)
                                 : HLEN_W'(pos[ts_slot]);
    lat_at_q5    <= HLEN_W'(pos[lat_slot]);
    for (int v = 0; v < 2; v++) begin
      logic [SLOT_IDX_W-1:0] l4_slot;
      l4_slot = pick_q4[UNIT_L4+v];
      if (carry[4].ptp) begin
        l4_ahead_q5[v] <= l4_slot < ptp_slot;
      end else begin
        l4_ahead_q5[v] <= (!lat_usable || l4_slot < lat_slot) && (!ts_usable || l4_slot < ts_slot);
      end
    end
  end

  assign read.at     = field_at_q5;
  assign read.lat_at = lat_at_q5;

  // Only the innermost L4 word written ahead of the fields is adjusted,
  // because an outer sum that covers the inner word already balances the
  // field change through it.
  always_ff @(posedge clk) begin
    logic en;
    logic use_inner;
    logic use_outer;
    logic level;
    logic csum_en;
    en        = field_en_q5 || lat_en_q5;
    use_inner = l4_act_q[5][1] && l4_ahead_q5[1];
    use_outer = l4_act_q[5][0] && l4_ahead_q5[0];
    level     = use_inner;
    csum_en   = en && (use_inner || use_outer);
    job_q[6].kind       <= int_job_q5 ? JOB_INT : JOB_PTP;
    job_q[6].en         <= en;
    job_q[6].miss       <= ptp_miss_q5;
    job_q[6].int_miss   <= int_miss_q5;
    job_q[6].field_pos  <= field_en_q5 ? field_pos_q5 : '0;
    job_q[6].field_en   <= field_en_q5;
    job_q[6].lat_pos    <= lat_en_q5 ? lat_pos_q5 : '0;
    job_q[6].lat_en     <= lat_en_q5;
    job_q[6].csum_en    <= csum_en;
    job_q[6].csum_inner <= use_inner;
    job_q[6].csum_udp   <= csum_en && l4_udp_q[5][level];
    job_q[6].csum_pos   <= csum_en ? l4_start_q[5][level]
                                     + (l4_udp_q[5][level] ? HLEN_W'(6) : HLEN_W'(16)) : '0;
    for (int s = 7; s <= LATENCY; s++) begin
      job_q[s] <= job_q[s-1];
    end
  end

  // FIELD WORDS AND BASES
  // The template unit reads the fields from its image at field_at_q5 and
  // lat_at_q5. A PTP job adds the correctionField to its offset, and an INT
  // job keeps TS_EGRESS_DELAY and the offset apart for the egress.
  function automatic logic [15:0] field_word_sum(logic [TS_W-1:0] field, logic field_on,
                                                 logic [31:0] lat, logic lat_on);
    logic [18:0] total;
    logic [16:0] once;
    total = '0;
    if (field_on) begin
      total = 19'(field[15:0]) + 19'(field[31:16]) + 19'(field[47:32]) + 19'(field[63:48]);
    end
    if (lat_on) begin
      total = total + 19'(lat[15:0]) + 19'(lat[31:16]);
    end
    once = 17'(total[15:0]) + 17'(total[18:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  logic [   TS_HALF:0] base_low_q7;  // with its carry
  logic [ TS_HALF-1:0] field_high_q7;
  logic [ TS_HALF-1:0] offset_high_q7;
  logic [ TS_HALF-1:0] offset_low_q7;
  logic [    TS_W-1:0] base_q                         [8:LATENCY];
  logic [    TS_W-1:0] lat_base_q                     [8:LATENCY];
  logic [        15:0] field_sum_q7;
  logic [PTP_BT_W-1:0] byte_time_q                    [6:LATENCY];

  always_ff @(posedge clk) begin
    base_low_q7 <= {1'b0, read.field[TS_HALF-1:0]} + {1'b0, offset_q[6][TS_HALF-1:0]};
    field_high_q7 <= read.field[TS_W-1:TS_HALF];
    offset_high_q7 <= offset_q[6][TS_W-1:TS_HALF];
    offset_low_q7 <= offset_q[6][TS_HALF-1:0];
    if (job_q[7].en && job_q[7].kind == JOB_INT) begin
      base_q[8]     <= TS_W'($signed(egress_delay_q[7]));
      lat_base_q[8] <= {offset_high_q7, offset_low_q7};
    end else begin
      base_q[8]     <= job_q[7].en ? {field_high_q7 + offset_high_q7 + TS_HALF'(base_low_q7[TS_HALF]),
                                      base_low_q7[TS_HALF-1:0]} : '0;
      lat_base_q[8] <= '0;
    end
    field_sum_q7 <= field_word_sum(read.field, job_q[6].field_en, read.lat_field, job_q[6].lat_en);
    byte_time_q[6] <= (field_en_q5 || lat_en_q5) ? byte_time_in[5] : '0;
    for (int s = 9; s <= LATENCY; s++) begin
      base_q[s]     <= base_q[s-1];
      lat_base_q[s] <= lat_base_q[s-1];
    end
    for (int s = 7; s <= LATENCY; s++) begin
      byte_time_q[s] <= byte_time_q[s-1];
    end
  end

  assign region_valid = carry[8].valid;

  // CHECKSUM WORDS
  logic [1:0][15:0] ptp_part;

  ppu_csum_upd u_csum (
      .clk        (clk),
      .hlen       (hlen_q[7]),
      .v4_act     (v4_act_q[7]),
      .v4_start   (v4_start_q[7]),
      .v4_len     (v4_len_q[7]),
      .v4_update  (v4_update_q[7]),
      .v4_residue (v4_residue_q[7]),
      .l4_act     (l4_act_q[7]),
      .l4_start   (l4_start_q[7]),
      .l4_udp     (l4_udp_q[7]),
      .l4_len     (l4_len_q[7]),
      .l4_body    (l4_body_q[7]),
      .ps_act     (ps_act_q[7]),
      .ps_start   (ps_start_q[7]),
      .ps_v6      (ps_v6_q[7]),
      .field_sum  (field_sum_q7),
      .region     (rgn.region),
      .patch_act  (out_patch_act),
      .patch_pos  (out_patch_pos),
      .patch_value(out_patch_value),
      .ptp_part   (ptp_part)
  );

  // RECORD
  always_comb begin
    out_valid    = carry[LATENCY].valid;
    out_id       = carry[LATENCY].id;
    out_egr_port = carry[LATENCY].egr_port;
    out_drop     = carry[LATENCY].drop;
    out_bank     = bank_q[LATENCY];
    out_err      = err_q[LATENCY];
    out_hlen_old = carry[LATENCY].pay_off;
    out_hlen_new = (err_q[LATENCY] == DPE_NONE) ? hlen_late[LATENCY] : '0;
  end

  always_comb begin
    out_ptp.kind      = job_q[LATENCY].kind;
    out_ptp.en        = job_q[LATENCY].en;
    out_ptp.miss      = job_q[LATENCY].miss;
    out_ptp.int_miss  = job_q[LATENCY].int_miss;
    out_ptp.field_pos = job_q[LATENCY].field_pos;
    out_ptp.field_en  = job_q[LATENCY].field_en;
    out_ptp.lat_pos   = job_q[LATENCY].lat_pos;
    out_ptp.lat_en    = job_q[LATENCY].lat_en;
    out_ptp.base      = base_q[LATENCY];
    out_ptp.lat_base  = lat_base_q[LATENCY];
    out_ptp.byte_time = byte_time_q[LATENCY];
    out_ptp.csum_en   = job_q[LATENCY].csum_en;
    out_ptp.csum_pos  = job_q[LATENCY].csum_pos;
    out_ptp.csum_udp  = job_q[LATENCY].csum_udp;
    out_ptp.csum_part = job_q[LATENCY].csum_en ? ptp_part[job_q[LATENCY].csum_inner] : '0;
  end

endmodule
