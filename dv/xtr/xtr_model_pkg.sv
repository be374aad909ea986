// Reference models of the Benes network, field extraction and the parse-time checksum work.
package xtr_model_pkg;
  import ppu_pkg::*;

  // BENES NETWORK
  // For every port p with bit d clear, the switch index is p with bit d
  // removed, and the partner port is p with bit d set.
  class benes_net #(int N = 64);
    localparam int LOG_N = $clog2(N);
    localparam int COLS  = 2 * LOG_N - 1;
    localparam int CTL_W = COLS * (N / 2);

    static function logic [N*8-1:0] run(input logic [N*8-1:0] din, input logic [CTL_W-1:0] ctl);
      logic [7:0] port [N];
      logic [7:0] held;
      logic [N*8-1:0] dout;
      int dim;
      int sw;

      for (int p = 0; p < N; p++) port[p] = din[8*p +: 8];
      for (int c = 0; c < COLS; c++) begin
        dim = (c < LOG_N) ? (LOG_N - 1 - c) : (c - LOG_N + 1);
        for (int p = 0; p < N; p++) begin
          if (((p >> dim) & 1) == 0) begin
            sw = ((p >> (dim + 1)) << dim) | (p & ((1 << dim) - 1));
            if (ctl[c*(N/2) + sw]) begin
              held                 = port[p];
              port[p]              = port[p + (1 << dim)];
              port[p + (1 << dim)] = held;
            end
          end
        end
      end
      for (int p = 0; p < N; p++) dout[8*p +: 8] = port[p];
      return dout;
    endfunction
  endclass

  // ONES' COMPLEMENT SUM
  function automatic int unsigned fold(input longint unsigned total);
    if (total == 0) return 0;
    return int'(((total - 1) % 65535) + 1);
  endfunction

  function automatic int unsigned comp16(input int unsigned value);
    return (~value) & 32'hffff;
  endfunction

  // EXTRACTION
  function automatic xres_t xtr_expect(input logic [LA_W-1:0] la, input xctl_t xctl,
                                       input logic hv_en, input logic [HV_IDX_W-1:0] hv_idx,
                                       input logic [CNT_W-1:0] vlan_cnt, input logic [CNT_W-1:0] mpls_cnt);
    logic [LA_W-1:0] routed;
    logic [7:0] slice_byte [SLICE_BYTES];
    int element;
    int shift;
    xres_t res;

    routed = benes_net#(64)::run(la, xctl.benes);
    for (int j = 0; j < SLICE_BYTES; j++) slice_byte[j] = routed[8*j +: 8];
    for (int k = 0; k < 4; k++) begin
      if (xctl.const_mask[k]) slice_byte[(int'(xctl.const_pos) + k) % 32] = xctl.const_val[8*k +: 8];
    end

    case (xctl.stack_sel)
      STK_VLAN: element = int'(vlan_cnt);
      STK_MPLS: element = int'(mpls_cnt);
      default:  element = 0;
    endcase
    shift = element * int'(xctl.stack_stride);

    res = '0;
    res.valid = 1'b1;
    res.slice = xctl.slice;
    res.hv_en = hv_en;
    res.hv_idx = HV_IDX_W'((int'(hv_idx) + element) % 64);
    for (int j = 0; j < SLICE_BYTES; j++) begin
      if (j - shift >= 0) begin
        res.data[8*j +: 8] = slice_byte[j - shift];
        res.mask[j]        = xctl.byte_mask[j - shift];
      end
    end
    return res;
  endfunction

  // PARSE-TIME CHECKSUMS
  function automatic int unsigned la_word(input logic [LA_W-1:0] la, input int first_byte);
    return {la[8*first_byte +: 8], la[8*(first_byte+1) +: 8]};
  endfunction

  function automatic void csum_expect(input logic [LA_W-1:0] la, input int off, input csum_kind_e kind,
                                      input logic v4_verify, input csum_run_t run_in,
                                      output csum_run_t run_out, output logic v4_bad);
    int ihl;
    int level;
    longint unsigned header;
    longint unsigned header_no_hc;
    longint unsigned pseudo;
    int unsigned hc;

    ihl = int'(la[3:0]);
    header = 0;
    header_no_hc = 0;
    for (int b = 0; b < 4 * ihl; b += 2) begin
      header += la_word(la, b);
      if (b != 10) header_no_hc += la_word(la, b);
    end
    hc = la_word(la, 10);
    v4_bad = v4_verify && (ihl < 5 || fold(header) != 32'hffff);

    level = (kind inside {CK_INNER_IPV4, CK_INNER_IPV6, CK_INNER_UDP, CK_INNER_TCP}) ? 1 : 0;
    run_out = run_in;
    case (kind)
      CK_OUTER_IPV4, CK_INNER_IPV4: begin
        pseudo = 0;
        for (int b = 12; b < 20; b += 2) pseudo += la_word(la, b);
        run_out.pseudo[level]   = 16'(fold(pseudo));
        run_out.ip_plen[level]  = 16'(la_word(la, 2) - 4 * ihl);
        run_out.ip_pend[level]  = OFF_W'(off + 4 * ihl);
        run_out.ip4sum[level]   = 16'(fold(longint'(comp16(hc)) + longint'(comp16(fold(header_no_hc)))));
        run_out.ip4valid[level] = 1'b1;
      end
      CK_OUTER_IPV6, CK_INNER_IPV6: begin
        pseudo = 0;
        for (int b = 8; b < 40; b += 2) pseudo += la_word(la, b);
        run_out.pseudo[level]  = 16'(fold(pseudo));
        run_out.ip_plen[level] = 16'(la_word(la, 4));
        run_out.ip_pend[level] = OFF_W'(off + 40);
      end
      CK_OUTER_UDP, CK_INNER_UDP, CK_OUTER_TCP, CK_INNER_TCP: begin
        run_out.l4kind[level]  = (kind inside {CK_OUTER_UDP, CK_INNER_UDP}) ? L4_UDP : L4_TCP;
        run_out.l4start[level] = OFF_W'(off);
        run_out.l4len[level]   = 16'(int'(run_in.ip_plen[level]) - (off - int'(run_in.ip_pend[level])));
      end
      default: ;
    endcase
  endfunction

endpackage
