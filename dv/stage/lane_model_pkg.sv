// Reference model of the parse lanes, written from the parse rules.
package lane_model_pkg;
  import ppu_pkg::*;

  typedef logic [7:0] byte_t;

  typedef struct {
    logic [ERR_CLASSES-1:0] flags;
    err_code_e              code;
    int                     stop_stage;
    int                     pay_off;
    csum_run_t              csum;
    xres_t                  res[STAGES];
    int                     wact_reads;   // bad wide actions read
    int                     stages_run;
    logic [8:0]             seen;         // rule coverage, COV_* bits
  } result_t;

  localparam int COV_ROUND_FIELD = 0;  // round-up that depends on the field
  localparam int COV_WACT_UNDO = 1;  // wide action parity after a good match
  localparam int COV_MARK_STOP = 2;  // stop after a mark
  localparam int COV_STACK_LIMIT = 3;  // push up to the limit exactly
  localparam int COV_PAR_ABOVE = 4;  // bad entry above the match only
  localparam int COV_PAR_BELOW = 5;  // bad entry below the match
  localparam int COV_END_EXACT = 6;  // next offset equals the window length
  localparam int COV_PAST_LIMIT = 7;  // push past the limit
  localparam int COV_OTHER_BAD = 8;  // a stage passed with a bad part in the other bank
  localparam int COV_POINTS = 9;

  // ARITHMETIC
  function automatic logic [15:0] fold(input longint total);
    if (total == 0) return 16'h0000;
    return 16'(((total - 1) % 65535) + 1);
  endfunction

  function automatic logic [15:0] word_at(input byte_t la[LA_BYTES], input int index);
    return {la[2*index], la[2*index+1]};
  endfunction

  // NETWORKS
  function automatic logic [KEY_W-1:0] ibfly(input logic [63:0] in,
                                             input logic [IBFLY_CTL_W-1:0] ctl);
    logic [63:0] port;
    port = in;
    for (int c = 0; c < 6; c++) begin
      for (int j = 0; j < 32; j++) begin
        int p0, p1;
        logic t;
        p0 = ((j >> c) << (c + 1)) | (j & ((1 << c) - 1));
        p1 = p0 + (1 << c);
        if (ctl[c*32+j]) begin
          t = port[p0];
          port[p0] = port[p1];
          port[p1] = t;
        end
      end
    end
    return port[KEY_W-1:0];
  endfunction

  function automatic xres_t extract(input byte_t la[LA_BYTES], input wact_body_t w, input int vlan,
                                    input int mpls);
    byte_t port [64];
    byte_t slice_byte [SLICE_BYTES];
    int    dims [11] = '{5, 4, 3, 2, 1, 0, 1, 2, 3, 4, 5};
    int e, shift;
    xres_t r;
    for (int i = 0; i < 64; i++) port[i] = la[i];
    for (int c = 0; c < 11; c++) begin
      for (int j = 0; j < 32; j++) begin
        int d, p0, p1;
        byte_t t;
        d  = dims[c];
        p0 = ((j >> d) << (d + 1)) | (j & ((1 << d) - 1));
        p1 = p0 + (1 << d);
        if (w.xctl.benes[c*32+j]) begin
          t = port[p0];
          port[p0] = port[p1];
          port[p1] = t;
        end
      end
    end
    for (int j = 0; j < SLICE_BYTES; j++) slice_byte[j] = port[j];
    for (int k = 0; k < 4; k++) begin
      if (w.xctl.const_mask[k] && int'(w.xctl.const_pos) + k < SLICE_BYTES) begin
        slice_byte[w.xctl.const_pos+k] = w.xctl.const_val[8*k+:8];
      end
    end
    e = (w.xctl.stack_sel == STK_VLAN) ? vlan : (w.xctl.stack_sel == STK_MPLS) ? mpls : 0;
    shift = e * w.xctl.stack_stride;
    r = '0;
    for (int j = 0; j < SLICE_BYTES; j++) begin
      if (j + shift < SLICE_BYTES) begin
        r.data[8*(j+shift)+:8] = slice_byte[j];
        r.mask[j+shift]        = w.xctl.byte_mask[j];
      end
    end
    r.valid  = 1'b1;
    r.slice  = w.xctl.slice;
    r.hv_en  = w.hv_en;
    r.hv_idx = HV_IDX_W'((int'(w.hv_idx) + e) % 64);
    return r;
  endfunction

  // LANE MODEL
  // Every table is held once for each configuration bank, and a packet
  // sees only its own bank.
  class lane_model;
    int stages;
    tcam_word_t tcam[BANKS][STAGES][ENTRIES];
    logic tcam_bad[BANKS][STAGES][ENTRIES];
    sact_body_t sact[BANKS][STAGES][ENTRIES];
    logic sact_bad[BANKS][STAGES][ENTRIES];
    wact_body_t wact[BANKS][STAGES][ENTRIES];
    logic wact_bad[BANKS][STAGES][ENTRIES];
    logic wact_known[BANKS][STAGES][ENTRIES];
    start_t start[BANKS];
    limits_t limits[BANKS];
    int new_bad;  // parity detections expected
    bit unknown_read;  // a probe parse hit a wide action never written

    function new(int stages);
      this.stages = stages;
      reset();
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < STAGES; s++) begin
          for (int i = 0; i < ENTRIES; i++) wact_known[b][s][i] = 1'b0;
        end
      end
    endfunction

    // Wide actions survive reset.
    function void reset();
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < STAGES; s++) begin
          for (int i = 0; i < ENTRIES; i++) begin
            tcam[b][s][i] = '0;
            tcam_bad[b][s][i] = 1'b0;
            sact[b][s][i] = '0;
            sact_bad[b][s][i] = 1'b0;
          end
        end
        start[b]  = '0;
        limits[b] = '0;
      end
    endfunction

    // Any bad TCAM word or short action in one stage of a bank
    function bit stage_bad(input int bank, input int s);
      for (int i = 0; i < ENTRIES; i++) begin
        if (tcam_bad[bank][s][i] || sact_bad[bank][s][i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Applies a slot at lane entry and returns the slot expected at the lane end.
    function slot_t slot(input slot_t sl);
      slot_t out;
      int b;
      out = sl;
      b   = sl.bank;
      if (sl.op == SLOT_COMMIT) begin
        case (sl.tbl)
          TBL_START:  start[b] = sl.start;
          TBL_LIMITS: limits[b] = sl.limits;
          default: begin
            if (sl.stage < stages) begin
              if (sl.parts[PART_TCAM]) begin
                if (sl.bad_parity && !tcam_bad[b][sl.stage][sl.index]) new_bad++;
                tcam[b][sl.stage][sl.index] = sl.tcam.word;
                tcam_bad[b][sl.stage][sl.index] = sl.bad_parity;
              end
              if (sl.parts[PART_SACT]) begin
                if (sl.bad_parity && !sact_bad[b][sl.stage][sl.index]) new_bad++;
                sact[b][sl.stage][sl.index] = sl.sact.body;
                sact_bad[b][sl.stage][sl.index] = sl.bad_parity;
              end
              if (sl.parts[PART_WACT]) begin
                wact[b][sl.stage][sl.index] = sl.wact.body;
                wact_bad[b][sl.stage][sl.index] = sl.bad_parity;
                wact_known[b][sl.stage][sl.index] = 1'b1;
              end
            end
          end
        endcase
      end else if (sl.op == SLOT_READBACK) begin
        case (sl.tbl)
          TBL_START:  out.start = start[b];
          TBL_LIMITS: if (sl.stage < stages) out.limits = limits[b];
          default: begin
            if (sl.stage < stages) begin
              if (sl.parts[PART_TCAM]) begin
                out.tcam.word   = tcam[b][sl.stage][sl.index];
                out.tcam.parity = ^tcam[b][sl.stage][sl.index] ^ tcam_bad[b][sl.stage][sl.index];
              end
              if (sl.parts[PART_SACT]) begin
                out.sact.body   = sact[b][sl.stage][sl.index];
                out.sact.parity = ^sact[b][sl.stage][sl.index] ^ sact_bad[b][sl.stage][sl.index];
              end
              if (sl.parts[PART_WACT]) begin
                out.wact.body   = wact[b][sl.stage][sl.index];
                out.wact.parity = ^wact[b][sl.stage][sl.index] ^ wact_bad[b][sl.stage][sl.index];
              end
            end
          end
        endcase
      end
      return out;
    endfunction

    // Parses one window with its bank's tables as they stand at its lane
    // entry. A probe of the other bank only compares results and may meet
    // wide actions that were never written.
    function result_t parse(input byte_t win[WIN_BYTES], input int wlen, input int bank,
                            input bit probe = 1'b0);
      result_t r;
      int state, off, vlan, mpls, mark;
      logic mark_set, done;
      kctl_t kctl;
      byte_t la   [LA_BYTES];

      r.flags = '0;
      r.code = ERR_NONE;
      r.csum = '0;
      r.wact_reads = 0;
      r.seen = '0;
      for (int s = 0; s < STAGES; s++) r.res[s] = '0;
      state = start[bank].state;
      kctl = start[bank].kctl;
      off = 0;
      vlan = 0;
      mpls = 0;
      mark = 0;
      mark_set = 1'b0;
      done = 1'b0;

      for (int s = 0; s < stages && !done; s++) begin
        logic [63:0] key_in;
        logic [KEY_W-1:0] key;
        logic key_overrun, hit, par, overrun, depth;
        int m, field, length, next_off;
        sact_body_t sa;
        wact_body_t wa;
        err_code_e  err;

        r.stages_run = s + 1;
        for (int i = 0; i < LA_BYTES; i++) la[i] = (off + i < wlen) ? win[off+i] : 8'h00;

        // key
        key_overrun = 1'b0;
        key_in = '0;
        for (int k = 0; k < KBYTES; k++) begin
          if (kctl.byte_use[k]) begin
            key_in[8*k+:8] = la[kctl.byte_sel[k]];
            if (off + kctl.byte_sel[k] >= wlen) key_overrun = 1'b1;
          end
        end
        key = ibfly(key_in, kctl.ibfly);

        // match
        hit = 1'b0;
        m   = ENTRIES;
        for (int i = 0; i < ENTRIES && !hit; i++) begin
          if (tcam[bank][s][i].valid &&
              ((tcam[bank][s][i].value ^ {STATE_W'(state), key}) & tcam[bank][s][i].mask) == '0) begin
            hit = 1'b1;
            m   = i;
          end
        end
        par = 1'b0;
        for (int i = 0; i < ENTRIES && i <= m; i++) begin
          if (tcam_bad[bank][s][i] || sact_bad[bank][s][i]) par = 1'b1;
        end
        for (int i = m + 1; i < ENTRIES; i++) begin
          if (hit && !par && (tcam_bad[bank][s][i] || sact_bad[bank][s][i])) begin
            r.seen[COV_PAR_ABOVE] = 1'b1;
          end
        end
        if (hit && par) r.seen[COV_PAR_BELOW] = 1'b1;
        if (hit && !par && wact_bad[bank][s][m]) r.seen[COV_WACT_UNDO] = 1'b1;
        if (!par && stage_bad(1 - bank, s)) r.seen[COV_OTHER_BAD] = 1'b1;
        if (hit) begin
          if (!wact_known[bank][s][m]) begin
            if (!probe) begin
              $fatal(1, "model: bank %0d stage %0d entry %0d wide action never written", bank, s,
                     m);
            end
            unknown_read = 1'b1;
          end
          if (wact_bad[bank][s][m]) begin
            par = 1'b1;
            r.wact_reads++;
          end
        end

        // length
        sa = sact[bank][s][m%ENTRIES];
        wa = wact[bank][s][m%ENTRIES];
        field = (la[kctl.len_byte] >> kctl.len_shift) &
                ((kctl.len_width >= 8) ? 255 : ((1 << kctl.len_width) - 1));
        case (sa.len_mode)
          LEN_X1:  length = field;
          LEN_X4:  length = field * 4;
          LEN_X8:  length = field * 8;
          default: length = 0;
        endcase
        length = length + sa.len_const;
        if (sa.round4 && sa.len_mode == LEN_X1 && field % 4 != 0) r.seen[COV_ROUND_FIELD] = 1'b1;
        if (sa.round4) length = (length + 3) / 4 * 4;
        next_off = off + length;
        overrun = key_overrun ||
                  (hit && sa.len_mode != LEN_FIXED && off + kctl.len_byte >= wlen) ||
                  (hit && next_off > wlen);
        depth = hit && ((sa.stack_op == STK_VLAN && vlan + 1 > limits[bank].vlan) ||
                        (sa.stack_op == STK_MPLS && mpls + 1 > limits[bank].mpls));

        // stop
        err = par ? ERR_PARITY : overrun ? ERR_OVERRUN : !hit ? ERR_NO_MATCH :
              depth ? ERR_DEPTH : ERR_NONE;
        if (hit && next_off == wlen) r.seen[COV_END_EXACT] = 1'b1;
        if (hit && ((sa.stack_op == STK_VLAN && vlan + 1 == limits[bank].vlan) ||
                    (sa.stack_op == STK_MPLS && mpls + 1 == limits[bank].mpls)))
          r.seen[COV_STACK_LIMIT] = 1'b1;
        if (depth) r.seen[COV_PAST_LIMIT] = 1'b1;
        if (err != ERR_NONE) begin
          if (mark_set) r.seen[COV_MARK_STOP] = 1'b1;
          if (r.code == ERR_NONE) r.code = err;
          r.flags[err-1] = 1'b1;
          r.stop_stage = s;
          r.pay_off = (mark_set && mark < off) ? mark : off;
          done = 1'b1;
          break;
        end

        // mark, extraction, verify, checksum state
        if (sa.mark_en && !mark_set) begin
          mark = off + sa.mark_const;
          mark_set = 1'b1;
        end
        r.res[s] = extract(la, wa, vlan, mpls);
        if (wa.v4_verify) begin
          int    ihl;
          longint total;
          ihl   = la[0] & 15;
          total = 0;
          for (int j = 0; j < 2 * ihl; j++) total += word_at(la, j);
          if (ihl < 5 || fold(total) != 16'hFFFF) begin
            if (r.code == ERR_NONE) r.code = ERR_CSUM;
            r.flags[ERR_CSUM-1] = 1'b1;
          end
        end
        update_csum(r.csum, la, off, wa.csum_kind);

        // advance
        state = sa.next_state;
        kctl  = wa.next_kctl;
        off   = next_off;
        if (sa.stack_op == STK_VLAN) vlan++;
        if (sa.stack_op == STK_MPLS) mpls++;
        if (sa.accept) begin
          r.stop_stage = s;
          r.pay_off = (mark_set && mark < off) ? mark : off;
          done = 1'b1;
        end
      end

      if (!done) begin
        if (r.code == ERR_NONE) r.code = ERR_DEPTH;
        r.flags[ERR_DEPTH-1] = 1'b1;
        r.stop_stage = stages;
        r.pay_off = (mark_set && mark < off) ? mark : off;
      end
      return r;
    endfunction

    // Checksum state of the parse, from the checksum state rules
    function void update_csum(inout csum_run_t c, input byte_t la[LA_BYTES], input int off,
                              input csum_kind_e kind);
      int v;
      v = (kind == CK_INNER_IPV4 || kind == CK_INNER_IPV6 || kind == CK_INNER_UDP ||
           kind == CK_INNER_TCP) ? 1 : 0;
      case (kind)
        CK_OUTER_IPV4, CK_INNER_IPV4: begin
          int ihl;
          longint s_sum, pseudo;
          logic [15:0] hc, s_fold, not_hc, not_s;
          ihl   = la[0] & 15;
          s_sum = 0;
          for (int j = 0; j < 2 * ihl; j++) if (j != 5) s_sum += word_at(la, j);
          pseudo = 0;
          for (int j = 6; j < 10; j++) pseudo += word_at(la, j);
          hc = word_at(la, 5);
          s_fold = fold(s_sum);
          c.pseudo[v] = fold(pseudo);
          c.ip_plen[v] = word_at(la, 1) - 16'(4 * ihl);
          c.ip_pend[v] = OFF_W'(off + 4 * ihl);
          not_hc = ~hc;
          not_s = ~s_fold;
          c.ip4sum[v] = fold(longint'(not_hc) + longint'(not_s));
          c.ip4valid[v] = 1'b1;
        end
        CK_OUTER_IPV6, CK_INNER_IPV6: begin
          longint pseudo;
          pseudo = 0;
          for (int j = 4; j < 20; j++) pseudo += word_at(la, j);
          c.pseudo[v]  = fold(pseudo);
          c.ip_plen[v] = word_at(la, 2);
          c.ip_pend[v] = OFF_W'(off + 40);
        end
        CK_OUTER_UDP, CK_INNER_UDP, CK_OUTER_TCP, CK_INNER_TCP: begin
          c.l4kind[v]  = (kind == CK_OUTER_UDP || kind == CK_INNER_UDP) ? L4_UDP : L4_TCP;
          c.l4start[v] = OFF_W'(off);
          c.l4len[v]   = c.ip_plen[v] - (16'(off) - 16'(c.ip_pend[v]));
        end
        default: ;
      endcase
    endfunction

  endclass

endpackage
