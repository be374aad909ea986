// Header engine that rebuilds the header region of one returned PHV.
module ppu_dprs_eng
  import ppu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RETURN, registered here
    input logic                    in_valid,
    input logic       [ PHV_W-1:0] in_data,
    input logic       [  ID_W-1:0] in_id,
    input logic       [  HV_W-1:0] in_hv,
    input logic       [  HV_W-1:0] in_hv_parse,
    input logic       [ OFF_W-1:0] in_pay_off,
    input csum_meta_t              in_csum,
    input logic       [PORT_W-1:0] in_egr_port,
    input logic                    in_drop,
    input logic                    in_bank,
    input logic                    in_no_prog,
    input logic       [  TS_W-1:0] in_ts,
    input logic                    in_ptp,

    // PTP REGISTERS, taken with the return
    input logic [    TS_W-1:0] ptp_delay,
    input logic [PTP_BT_W-1:0] ptp_byte_time,

    // PROGRAM
    input logic     [1:0][DP_BENES_CTL_W-1:0] benes,
    input dp_slot_t [1:0][      DP_SLOTS-1:0] slots,

    // REGION, five cycles ahead of its checksum words
    output logic             region_valid,
    output logic [PHV_W-1:0] region,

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

  localparam int LATENCY = 13;  // stages after the input register
  localparam int HALF = DP_BENES_N / 2;
  localparam int LEVELS = $clog2(DP_BENES_N);
  localparam int SUM_W = 14;  // sums of up to 32 slot lengths
  localparam int SLOT_IDX_W = $clog2(DP_SLOTS);

  // Checksum units picked from the program, outer level first
  localparam int UNIT_IPV4 = 0;
  localparam int UNIT_L4 = 2;
  localparam int UNIT_PSEUDO = 4;
  localparam int UNIT_PTP = 6;
  localparam int UNITS = 7;

  typedef struct packed {
    logic              valid;
    logic              ptp;
    logic              bank;
    logic              no_prog;
    logic              drop;
    logic [PORT_W-1:0] egr_port;
    logic [ID_W-1:0]   id;
    logic [OFF_W-1:0]  pay_off;
  } carry_t;

  typedef logic [SUM_W-1:0] sum_t;

  // CONTROL PIPELINE
  carry_t [LATENCY:0] carry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry[0].valid <= 1'b0;
    end else begin
      carry[0].valid <= in_valid;
    end
    carry[0].ptp      <= in_ptp;
    carry[0].bank     <= in_bank;
    carry[0].no_prog  <= in_no_prog;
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
      carry[s].bank     <= carry[s-1].bank;
      carry[s].no_prog  <= carry[s-1].no_prog;
      carry[s].drop     <= carry[s-1].drop;
      carry[s].egr_port <= carry[s-1].egr_port;
      carry[s].id       <= carry[s-1].id;
      carry[s].pay_off  <= carry[s-1].pay_off;
    end
  end

  // INPUT REGISTER
  logic       [PHV_W-1:0]       phv_q;
  logic       [ HV_W-1:0]       hv_q;
  logic       [ HV_W-1:0]       hv_parse_q                                        [1:4];
  csum_meta_t                   csum_q                                            [1:4];
  logic       [ HV_W-1:0]       hv_parse_in;
  csum_meta_t                   csum_in;
  logic       [ROLES-1:0][15:0] role_sum_q4;  // parse-time role values at stage 4

  always_ff @(posedge clk) begin
    phv_q         <= in_data;
    hv_q          <= in_hv;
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

  // TEMPLATE IMAGE
  // Each column takes its control from the bank that the packet carries, so
  // the 4,352 control bits never travel down the pipeline.
  localparam int PIPE_COLS[6] = '{0, 4, 8, 12, 16, 17};

  function automatic int col_dim(int c);
    return (c < LEVELS) ? (LEVELS - 1 - c) : (c - LEVELS + 1);
  endfunction

  logic [PHV_W-1:0] image[0:5];

  assign image[0] = phv_q;

  for (genvar p = 0; p < 5; p++) begin : g_image
    localparam int FIRST = PIPE_COLS[p];
    localparam int LAST = PIPE_COLS[p+1];

    logic [PHV_W-1:0] col_data[LAST-FIRST+1];

    assign col_data[0] = image[p];

    for (genvar c = FIRST; c < LAST; c++) begin : g_col
      logic [HALF-1:0] ctl;

      assign ctl = carry[p].bank ? benes[1][c*HALF+:HALF] : benes[0][c*HALF+:HALF];

      ppu_benes_col #(
          .PORTS(DP_BENES_N),
          .WIDTH(8),
          .DIMENSION(col_dim(c))
      ) u_col (
          .din (col_data[c-FIRST]),
          .ctl (ctl),
          .dout(col_data[c-FIRST+1])
      );
    end

    always_ff @(posedge clk) begin
      image[p+1] <= col_data[LAST-FIRST];
    end
  end

  // EMIT AND FIELD BYTE
  dp_slot_t [DP_SLOTS-1:0] slot[0:4];

  for (genvar s = 0; s <= 4; s++) begin : g_slot_sel
    assign slot[s] = carry[s].bank ? slots[1] : slots[0];
  end

  logic [DP_SLOTS-1:0]      emit_q1;
  logic [DP_SLOTS-1:0][7:0] field_byte_q1;

  always_ff @(posedge clk) begin
    for (int k = 0; k < DP_SLOTS; k++) begin
      emit_q1[k]       <= slot[0][k].en && hv_q[slot[0][k].hv_idx] && !carry[0].no_prog;
      field_byte_q1[k] <= phv_q[8*slot[0][k].len_byte+:8];
    end
  end

  // LENGTH AND CAPACITY
  // An oversized slot is cut to its capacity. The packet is discarded
  // anyway, and the cut keeps the sums below in range.
  logic [DP_SLOTS-1:0]      emit_q2;
  logic [DP_SLOTS-1:0][8:0] len_q2;
  logic                     over_q2;

  always_ff @(posedge clk) begin
    logic over;
    over = 1'b0;
    for (int k = 0; k < DP_SLOTS; k++) begin
      logic [ 7:0] field;
      logic [ 7:0] width_mask;
      logic [11:0] length;
      width_mask = (slot[1][k].len_width >= 4'd8) ? 8'hFF : 8'((9'd1 << slot[1][k].len_width) - 9'd1);
      field = (field_byte_q1[k] >> slot[1][k].len_shift) & width_mask;
      case (slot[1][k].len_mode)
        LEN_X1:  length = 12'(field) + 12'(slot[1][k].len_const);
        LEN_X4:  length = {2'b00, field, 2'b00} + 12'(slot[1][k].len_const);
        LEN_X8:  length = {1'b0, field, 3'b000} + 12'(slot[1][k].len_const);
        default: length = 12'(slot[1][k].len_const);
      endcase
      if (emit_q1[k] && length > 12'(slot[1][k].cap)) begin
        over = 1'b1;
        len_q2[k] <= slot[1][k].cap;
      end else begin
        len_q2[k] <= emit_q1[k] ? length[8:0] : 9'd0;
      end
    end
    emit_q2 <= emit_q1;
    over_q2 <= over;
  end

  // SLOT OFFSETS
  // Inclusive prefix sums of the emitted lengths, three levels then two.
  sum_t [DP_SLOTS-1:0]      prefix_q3;
  sum_t [DP_SLOTS-1:0]      prefix_q4;
  logic [DP_SLOTS-1:0][8:0] len_q3;
  logic [DP_SLOTS-1:0][8:0] len_q4;
  logic                     over_q3;

  always_ff @(posedge clk) begin
    sum_t [DP_SLOTS-1:0] acc;
    for (int k = 0; k < DP_SLOTS; k++) begin
      acc[k] = sum_t'(len_q2[k]);
    end
    for (int l = 0; l < 3; l++) begin
      for (int k = DP_SLOTS - 1; k >= (1 << l); k--) begin
        acc[k] = acc[k] + acc[k-(1<<l)];
      end
    end
    prefix_q3 <= acc;
    len_q3    <= len_q2;
    over_q3   <= over_q2;
  end

  logic    [HLEN_W-1:0] hlen_q4;
  dp_err_e              err_q4;

  always_ff @(posedge clk) begin
    sum_t [DP_SLOTS-1:0] acc;
    acc = prefix_q3;
    for (int l = 3; l < SLOT_IDX_W; l++) begin
      for (int k = DP_SLOTS - 1; k >= (1 << l); k--) begin
        acc[k] = acc[k] + acc[k-(1<<l)];
      end
    end
    prefix_q4 <= acc;
    len_q4    <= len_q3;
    hlen_q4   <= HLEN_W'(acc[DP_SLOTS-1]);
    // a region past 512 bytes does not fit the record
    if (carry[3].no_prog) begin
      err_q4 <= DPE_NO_PROG;
    end else if (over_q3 || acc[DP_SLOTS-1] > sum_t'(PHV_BYTES)) begin
      err_q4 <= DPE_CAPACITY;
    end else begin
      err_q4 <= DPE_NONE;
    end
  end

  // SLOT BOUNDARIES
  // Every slot toggles the marker at its first byte and one past its last.
  // Each byte XORs its own hits over all slots from split decodes, which
  // keeps the logic flat instead of a chain of 64 toggles on the vector.
  localparam int ROW_W = 4;
  localparam int ROWS = PHV_BYTES >> ROW_W;
  localparam int COLS = 1 << ROW_W;

  logic [PHV_BYTES-1:0] mark_q3;

  always_ff @(posedge clk) begin
    logic [DP_SLOTS-1:0][ROWS-1:0] start_row;
    logic [DP_SLOTS-1:0][COLS-1:0] start_col;
    logic [DP_SLOTS-1:0][ROWS-1:0] end_row;
    logic [DP_SLOTS-1:0][COLS-1:0] end_col;
    for (int k = 0; k < DP_SLOTS; k++) begin
      logic [9:0] last;
      last = 10'(slot[2][k].pos) + 10'(len_q2[k]);
      start_row[k] = '0;
      start_col[k] = '0;
      end_row[k] = '0;
      end_col[k] = '0;
      start_row[k][slot[2][k].pos[8:ROW_W]] = len_q2[k] != 9'd0;
      start_col[k][slot[2][k].pos[ROW_W-1:0]] = 1'b1;
      end_row[k][last[8:ROW_W]] = len_q2[k] != 9'd0 && !last[9];
      end_col[k][last[ROW_W-1:0]] = 1'b1;
    end
    for (int b = 0; b < PHV_BYTES; b++) begin
      logic toggle;
      toggle = 1'b0;
      for (int k = 0; k < DP_SLOTS; k++) begin
        toggle = toggle ^ (start_row[k][b/COLS] && start_col[k][b%COLS])
                 ^ (end_row[k][b/COLS] && end_col[k][b%COLS]);
      end
      mark_q3[b] <= toggle;
    end
  end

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
        if (emit_q2[k] && kind_match(u, slot[2][k].csum_kind)) begin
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

  function automatic logic [HLEN_W-1:0] slot_start(
      sum_t [DP_SLOTS-1:0] prefix, logic [DP_SLOTS-1:0][8:0] len, logic [SLOT_IDX_W-1:0] k);
    return HLEN_W'(prefix[k] - sum_t'(len[k]));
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

      v4_act_q[5][v] <= found_q4[UNIT_IPV4+v] && len_q4[ipv4_slot] >= 9'd12;
      v4_start_q[5][v] <= slot_start(prefix_q4, len_q4, ipv4_slot);
      v4_len_q[5][v] <= len_q4[ipv4_slot];
      v4_update_q[5][v]  <= hv_parse_q[4][slot[4][ipv4_slot].hv_idx] && csum_q[4].valid[ROLE_OUTER_IPV4+v];
      v4_residue_q[5][v] <= role_sum_q4[ROLE_OUTER_IPV4+v];

      udp = slot[4][l4_slot].csum_kind == CK_OUTER_UDP || slot[4][l4_slot].csum_kind == CK_INNER_UDP;
      word_end = (HLEN_W + 1)'(slot_start(prefix_q4, len_q4, l4_slot)) + (udp ? 11'd8 : 11'd18);
      l4_act_q[5][v]   <= found_q4[UNIT_L4+v] && hv_parse_q[4][slot[4][l4_slot].hv_idx]
                          && csum_q[4].valid[ROLE_OUTER_L4+v] && word_end <= (HLEN_W+1)'(hlen_q4);
      l4_start_q[5][v] <= slot_start(prefix_q4, len_q4, l4_slot);
      l4_udp_q[5][v] <= udp;
      l4_len_q[5][v] <= csum_q[4].l4len[v];
      l4_body_q[5][v] <= role_sum_q4[ROLE_OUTER_L4+v];

      ps_act_q[5][v] <= found_q4[UNIT_PSEUDO+v];
      ps_start_q[5][v] <= slot_start(prefix_q4, len_q4, pseudo_slot);
      ps_v6_q[5][v]    <= slot[4][pseudo_slot].csum_kind == CK_OUTER_IPV6
                          || slot[4][pseudo_slot].csum_kind == CK_INNER_IPV6;
    end
    hlen_q[5] <= hlen_q4;
    err_q[5]  <= err_q4;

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

  always_ff @(posedge clk) begin
    ts_q <= in_ts;
    delay_q <= ptp_delay;
    byte_time_in[0] <= ptp_byte_time;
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

  // PTP SLOT
  typedef struct packed {
    logic              en;
    logic              miss;
    logic [HLEN_W-1:0] field_pos;
    logic              csum_en;
    logic              csum_inner;
    logic              csum_udp;
    logic [HLEN_W-1:0] csum_pos;
  } ptp_ctl_t;

  logic                  ptp_en_q5;
  logic                  ptp_miss_q5;
  logic     [HLEN_W-1:0] field_pos_q5;
  logic     [HLEN_W-1:0] field_at_q5;  // template byte of the field
  logic     [       1:0] l4_ahead_q5;  // L4 role slot comes before the PTP slot
  ptp_ctl_t              ptp_q                                                  [6:LATENCY];

  always_ff @(posedge clk) begin
    logic [SLOT_IDX_W-1:0] ptp_slot;
    logic                  usable;
    logic                  wanted;
    ptp_slot = pick_q4[UNIT_PTP];
    usable   = found_q4[UNIT_PTP] && len_q4[ptp_slot] >= 9'(PTP_MIN_SLOT);
    wanted   = carry[4].ptp && !carry[4].drop && err_q4 == DPE_NONE;
    ptp_en_q5    <= wanted && usable;
    ptp_miss_q5  <= wanted && !usable;
    field_pos_q5 <= slot_start(prefix_q4, len_q4, ptp_slot) + HLEN_W'(PTP_FIELD_OFF);
    field_at_q5  <= HLEN_W'(slot[4][ptp_slot].pos) + HLEN_W'(PTP_FIELD_OFF);
    for (int v = 0; v < 2; v++) begin
      l4_ahead_q5[v] <= pick_q4[UNIT_L4+v] < ptp_slot;
    end
  end

  // Only the innermost L4 word written ahead of the PTP slot is adjusted,
  // because an outer sum that covers the inner word already balances the
  // field change through it.
  always_ff @(posedge clk) begin
    logic use_inner;
    logic use_outer;
    logic level;
    use_inner = l4_act_q[5][1] && l4_ahead_q5[1];
    use_outer = l4_act_q[5][0] && l4_ahead_q5[0];
    level     = use_inner;
    ptp_q[6].en <= ptp_en_q5;
    ptp_q[6].miss <= ptp_miss_q5;
    ptp_q[6].field_pos <= ptp_en_q5 ? field_pos_q5 : '0;
    ptp_q[6].csum_en <= ptp_en_q5 && (use_inner || use_outer);
    ptp_q[6].csum_inner <= use_inner;
    ptp_q[6].csum_udp <= ptp_en_q5 && (use_inner || use_outer) && l4_udp_q[5][level];
    ptp_q[6].csum_pos   <= (ptp_en_q5 && (use_inner || use_outer))
                           ? l4_start_q[5][level] + (l4_udp_q[5][level] ? HLEN_W'(6) : HLEN_W'(16))
                           : '0;
    for (int s = 7; s <= LATENCY; s++) begin
      ptp_q[s] <= ptp_q[s-1];
    end
  end

  // CORRECTION FIELD
  // The field is read from the template image at the slot's programmed
  // position. The shifter takes the high position bits first, so each level
  // keeps only the bytes that the lower bits can still reach.
  function automatic logic [63:0] template_field(logic [PHV_W-1:0] tmpl, logic [HLEN_W-1:0] at);
    logic [2*PHV_BYTES+6:0][7:0] window;
    window = '0;
    for (int i = 0; i < PHV_BYTES; i++) begin
      window[i] = tmpl[8*i+:8];
    end
    for (int b = HLEN_W - 1; b >= 0; b--) begin
      for (int i = 0; i < (1 << b) + 7; i++) begin
        if (at[b]) begin
          window[i] = window[i+(1<<b)];
        end
      end
    end
    return {window[0], window[1], window[2], window[3], window[4], window[5], window[6], window[7]};
  endfunction

  function automatic logic [15:0] word_sum(logic [63:0] field);
    logic [17:0] total;
    logic [16:0] folded;
    total  = 18'(field[63:48]) + 18'(field[47:32]) + 18'(field[31:16]) + 18'(field[15:0]);
    folded = 17'(total[15:0]) + 17'(total[17:16]);
    return folded[15:0] + 16'(folded[16]);
  endfunction

  logic [        63:0] field_q6;
  logic [   TS_HALF:0] base_low_q7;  // with its carry
  logic [ TS_HALF-1:0] field_high_q7;
  logic [ TS_HALF-1:0] offset_high_q7;
  logic [    TS_W-1:0] base_q                         [8:LATENCY];
  logic [        15:0] field_sum_q7;
  logic [PTP_BT_W-1:0] byte_time_q                    [6:LATENCY];

  always_ff @(posedge clk) begin
    field_q6 <= template_field(image[5], field_at_q5);
    base_low_q7 <= {1'b0, field_q6[TS_HALF-1:0]} + {1'b0, offset_q[6][TS_HALF-1:0]};
    field_high_q7 <= field_q6[TS_W-1:TS_HALF];
    offset_high_q7 <= offset_q[6][TS_W-1:TS_HALF];
    base_q[8]      <= ptp_q[7].en ? {field_high_q7 + offset_high_q7 + TS_HALF'(base_low_q7[TS_HALF]),
                                     base_low_q7[TS_HALF-1:0]} : '0;
    field_sum_q7 <= word_sum(field_q6);
    byte_time_q[6] <= ptp_en_q5 ? byte_time_in[5] : '0;
    for (int s = 9; s <= LATENCY; s++) begin
      base_q[s] <= base_q[s-1];
    end
    for (int s = 7; s <= LATENCY; s++) begin
      byte_time_q[s] <= byte_time_q[s-1];
    end
  end

  // COMPACTION
  logic [PHV_W-1:0] region_q8;

  ppu_dprs_cmp u_cmp (
      .clk   (clk),
      .mark  (mark_q3),
      .tmpl  (image[5]),
      .region(region_q8)
  );

  assign region_valid = carry[8].valid;
  assign region       = region_q8;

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
      .region     (region_q8),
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
    out_bank     = carry[LATENCY].bank;
    out_err      = err_q[LATENCY];
    out_hlen_old = carry[LATENCY].pay_off;
    out_hlen_new = (err_q[LATENCY] == DPE_NONE) ? hlen_late[LATENCY] : '0;
  end

  always_comb begin
    out_ptp.en        = ptp_q[LATENCY].en;
    out_ptp.miss      = ptp_q[LATENCY].miss;
    out_ptp.field_pos = ptp_q[LATENCY].field_pos;
    out_ptp.base      = base_q[LATENCY];
    out_ptp.byte_time = byte_time_q[LATENCY];
    out_ptp.csum_en   = ptp_q[LATENCY].csum_en;
    out_ptp.csum_pos  = ptp_q[LATENCY].csum_pos;
    out_ptp.csum_udp  = ptp_q[LATENCY].csum_udp;
    out_ptp.csum_part = ptp_q[LATENCY].csum_en ? ptp_part[ptp_q[LATENCY].csum_inner] : '0;
  end

endmodule
