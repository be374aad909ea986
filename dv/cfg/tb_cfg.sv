// Unit testbench of the register port.
`timescale 1ns / 1ps
module tb_cfg #(
    parameter int STAGES = ppu_pkg::STAGES  // stages the register port is built for
);
  import ppu_pkg::*;

  import "DPI-C" function void cfg_seed(input int seed);
  import "DPI-C" function int  cfg_regs_check();
  import "DPI-C" function void cfg_gen(input int table_sel, input int mask_bits);
  import "DPI-C" function int  cfg_word(input int index);
  import "DPI-C" function int  cfg_stored_parity();
  import "DPI-C" function int  cfg_parity(input int part);
  import "DPI-C" function int  cfg_field(input int id);
  import "DPI-C" function int  cfg_cmd_word(input int op, input int table_sel, input int parts,
                                            input int bad_par, input int stage, input int index,
                                            input int bank);
  import "DPI-C" function int  cfg_ctrl_outcome(input int data, input int pending);
  import "DPI-C" function int  cfg_cmd_bank_refused(input int cmd, input int pending, input int active);
  import "DPI-C" function int  cfg_dp_write_refused(input int bank, input int pending, input int active);
  import "DPI-C" function int  cfg_parity_info(input int stage, input int part, input int index,
                                               input int bank);

  // REGISTER MAP
  localparam logic [15:0] A_ID          = 16'h0000;
  localparam logic [15:0] A_STATUS      = 16'h0004;
  localparam logic [15:0] A_IRQ_STATUS  = 16'h0008;
  localparam logic [15:0] A_IRQ_ENABLE  = 16'h000C;
  localparam logic [15:0] A_PARITY_INFO = 16'h0010;
  localparam logic [15:0] A_DP_CTRL     = 16'h0014;
  localparam logic [15:0] A_CNT_CLEAR   = 16'h0018;
  localparam logic [15:0] A_CMD         = 16'h0020;
  localparam logic [15:0] A_PTP_LO      = 16'h0030;
  localparam logic [15:0] A_PTP_HI      = 16'h0034;
  localparam logic [15:0] A_PTP_BT      = 16'h0038;
  localparam logic [15:0] A_TS_DELAY    = 16'h003C;
  localparam logic [15:0] A_STAGE       = 16'h0100;
  localparam logic [15:0] A_RDBK        = 16'h0200;
  localparam logic [15:0] A_COUNT       = 16'h0400;
  localparam logic [15:0] A_DP0         = 16'h1000;
  localparam logic [15:0] A_DP1         = 16'h1800;
  localparam logic [1:0]  OKAY          = 2'd0;
  localparam logic [1:0]  SLVERR        = 2'd2;
  localparam int          WATCHDOG      = 200000;
  localparam int          LANE_LATENCY  = 55;  // slot issue to readback return
  localparam int          COUNT_WORDS   = 18;  // counters 0 to 17
  localparam int          INT_MISSED    = 17;
  localparam logic [31:0] PTP_BT_INIT   = 32'h051E_B852;

  typedef enum int {
    K_ID, K_STATUS, K_IRQ_STATUS, K_IRQ_ENABLE, K_PARITY_INFO, K_DP_CTRL, K_CNT_CLEAR, K_CMD,
    K_PTP_LO, K_PTP_HI, K_PTP_BT, K_TS_DELAY, K_STAGE, K_RDBK, K_COUNT, K_DP, K_NONE
  } kind_e;

  // CLOCK, RESET AND DUT
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        irq;
  int unsigned cycle = 0;
  int          errors = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  ppu_axil_if axi ();
  ppu_slot_if slot_bus ();
  ppu_rdbk_if rdbk_bus ();
  ppu_dcfg_if dcfg_bus ();
  ppu_evt_if  evt_bus ();

  ppu_cfg #(
    .BUILT_STAGES(STAGES)
  ) dut (
    .clk   (clk),
    .rst_n (rst_n),
    .axi   (axi.slave),
    .slot  (slot_bus.cfg),
    .rdbk  (rdbk_bus.dst),
    .dcfg  (dcfg_bus.cfg),
    .evt   (evt_bus.cfg),
    .irq   (irq)
  );

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ADDRESS MAP MODEL
  function automatic kind_e classify(logic [15:0] addr);
    int word = int'(addr[15:2]);
    int byte_addr = word * 4;
    if (byte_addr < 16'h0100) begin
      case (byte_addr)
        'h00: return K_ID;
        'h04: return K_STATUS;
        'h08: return K_IRQ_STATUS;
        'h0C: return K_IRQ_ENABLE;
        'h10: return K_PARITY_INFO;
        'h14: return K_DP_CTRL;
        'h18: return K_CNT_CLEAR;
        'h20: return K_CMD;
        'h30: return K_PTP_LO;
        'h34: return K_PTP_HI;
        'h38: return K_PTP_BT;
        'h3C: return K_TS_DELAY;
        default: return K_NONE;
      endcase
    end
    if (byte_addr >= 'h0100 && byte_addr <= 'h01FC) return K_STAGE;
    if (byte_addr >= 'h0200 && byte_addr <= 'h02FC) return K_RDBK;
    if (byte_addr >= 'h0400 && byte_addr <= 'h0444) return K_COUNT;
    if (byte_addr >= 'h1000 && byte_addr <= 'h131C) return K_DP;
    if (byte_addr >= 'h1800 && byte_addr <= 'h1B1C) return K_DP;
    return K_NONE;
  endfunction

  // DEPARSE BANK STAND-IN
  // A switch request flips the active bank and opens a switch in the next
  // cycle, as the deparser does. With auto_end set the switch ends by
  // itself after a random time, sooner after a force-complete, but never
  // while a write is open, because the outcome of a bank request in the
  // cycle a switch ends is free.
  logic [31:0] dp_mem [2][256];
  logic [31:0] dp_rdata;
  int          switch_count = 0;
  int          force_count = 0;
  int          switch_ends = 0;
  bit          auto_end = 1'b1;
  bit          hold_switch = 1'b0;
  bit          write_open = 1'b0;
  bit          end_pulse = 1'b0;
  int unsigned end_at = 0;

  assign dcfg_bus.rdata = dp_rdata;

  always @(posedge clk) begin
    if (dcfg_bus.we) begin
      dp_mem[dcfg_bus.wbank][dcfg_bus.waddr] <= dcfg_bus.wdata;
      if (dcfg_bus.pending || dcfg_bus.wbank == dcfg_bus.active)
        fail($sformatf("bank %0d written while active=%0d pending=%0d", dcfg_bus.wbank, dcfg_bus.active, dcfg_bus.pending));
      if (dcfg_bus.waddr >= DP_BANK_WORDS) fail($sformatf("bank word %0d written", dcfg_bus.waddr));
    end
    if (dcfg_bus.re) dp_rdata <= dp_mem[dcfg_bus.rbank][dcfg_bus.raddr];
    if (dcfg_bus.switch_req) switch_count++;
    if (dcfg_bus.force_req) force_count++;
    if (!rst_n) begin
      dcfg_bus.active  <= 1'b0;
      dcfg_bus.pending <= 1'b0;
      dcfg_bus.loaded  <= 2'b00;
    end else if (dcfg_bus.switch_req && !dcfg_bus.pending) begin
      dcfg_bus.active                    <= !dcfg_bus.active;
      dcfg_bus.pending                   <= 1'b1;
      dcfg_bus.loaded[!dcfg_bus.active]  <= 1'b1;
      end_at = cycle + $urandom_range(4, 80);
    end else if (dcfg_bus.pending && auto_end && !hold_switch && !write_open && cycle >= end_at) begin
      dcfg_bus.pending <= 1'b0;
      end_pulse = 1'b1;
      switch_ends++;
    end
    if (dcfg_bus.force_req && end_at > cycle + 8) end_at = cycle + $urandom_range(2, 8);
  end

  // MAINTENANCE SLOT DISPATCHER STAND-IN
  typedef struct {
    slot_t slot;
    bit    named;
    int    fields[15];
  } exp_slot_t;

  typedef struct {
    slot_t       slot;
    int unsigned due;
  } rdbk_job_t;

  exp_slot_t   exp_slots[$];
  rdbk_job_t   rdbk_jobs[$];
  int          grant_pct = 100;
  logic        grant = 1'b1;
  int unsigned last_issue = 0;
  bit          issued_once = 1'b0;
  int unsigned min_gap = 1000;
  int          issues = 0;
  int          rdbk_delay_min = 1;
  int          rdbk_delay_max = 30;
  int          rdbk_returned = 0;
  slot_t       last_issued;

  assign slot_bus.issue = slot_bus.req & grant;

  always @(negedge clk) grant <= ($urandom_range(0, 99) < grant_pct);

  function automatic void compare_slot(slot_t got, exp_slot_t want);
    if (got !== want.slot) begin
      fail($sformatf("slot differs: op %0d/%0d tbl %0d/%0d stage %0d/%0d index %0d/%0d parts %0d/%0d par %0d%0d%0d/%0d%0d%0d bad %0d/%0d",
                     got.op, want.slot.op, got.tbl, want.slot.tbl, got.stage, want.slot.stage, got.index, want.slot.index,
                     got.parts, want.slot.parts, got.wact.parity, got.sact.parity, got.tcam.parity,
                     want.slot.wact.parity, want.slot.sact.parity, want.slot.tcam.parity, got.bad_parity, want.slot.bad_parity));
      if (got.tcam.word !== want.slot.tcam.word) fail("slot tcam word differs");
      if (got.sact.body !== want.slot.sact.body) fail("slot short action differs");
      if (got.wact.body !== want.slot.wact.body) fail("slot wide action differs");
      if (got.start !== want.slot.start) fail("slot start entry differs");
      if (got.limits !== want.slot.limits) fail("slot limits differ");
    end
    if (want.named) begin
      if (got.tbl == TBL_ENTRY) begin
        if (int'(got.tcam.word.valid) != want.fields[0]) fail("tcam valid field");
        if (int'(got.tcam.word.value[31:0]) != want.fields[1]) fail("tcam key field");
        if (int'(got.sact.body.next_state) != want.fields[2]) fail("next_state field");
        if (int'(got.sact.body.len_const) != want.fields[3]) fail("len_const field");
        if (int'(got.sact.body.mark_const) != want.fields[4]) fail("mark_const field");
        if (int'(got.wact.body.xctl.byte_mask) != want.fields[5]) fail("byte_mask field");
        if (int'(got.wact.body.xctl.slice) != want.fields[6]) fail("slice field");
        if (int'(got.wact.body.hv_idx) != want.fields[7]) fail("hv_idx field");
        if (int'(got.wact.body.csum_kind) != want.fields[8]) fail("csum_kind field");
        if (int'(got.wact.body.next_kctl.len_width) != want.fields[9]) fail("len_width field");
        if (int'(got.wact.body.xctl.const_val) != want.fields[10]) fail("const_val field");
      end else if (got.tbl == TBL_START) begin
        if (int'(got.start.state) != want.fields[11]) fail("start state field");
        if (int'(got.start.kctl.len_byte) != want.fields[12]) fail("start len_byte field");
      end else begin
        if (int'(got.limits.vlan) != want.fields[13]) fail("vlan limit field");
        if (int'(got.limits.mpls) != want.fields[14]) fail("mpls limit field");
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && slot_bus.req && slot_bus.issue) begin
      if (issued_once) begin
        if (cycle - last_issue < SLOT_GAP) fail($sformatf("slots %0d cycles apart", cycle - last_issue));
        if (cycle - last_issue < min_gap) min_gap = cycle - last_issue;
      end
      issued_once = 1'b1;
      last_issue  = cycle;
      last_issued = slot_bus.slot;
      issues++;
      if (exp_slots.size() == 0) begin
        fail("slot issued with no good CMD waiting");
      end else begin
        compare_slot(slot_bus.slot, exp_slots.pop_front());
      end
      if (slot_bus.slot.op == SLOT_READBACK) begin
        rdbk_job_t job;
        int unsigned due;
        due = cycle + $urandom_range(rdbk_delay_min, rdbk_delay_max);
        if (rdbk_jobs.size() > 0 && rdbk_jobs[$].due >= due) due = rdbk_jobs[$].due + 1;
        job.slot = slot_bus.slot;
        job.due  = due;
        rdbk_jobs.push_back(job);
      end
    end
  end

  // READBACK RETURN STAND-IN
  logic [STAGE_WORDS*32-1:0] rdbk_sent;

  initial begin
    rdbk_bus.valid = 1'b0;
    rdbk_bus.slot  = '0;
    forever begin
      @(negedge clk);
      rdbk_bus.valid <= 1'b0;
      if (rst_n && rdbk_jobs.size() > 0 && cycle >= rdbk_jobs[0].due) begin
        rdbk_job_t job;
        slot_t     back;
        logic [STAGE_WORDS*32-1:0] img;
        logic [2:0] par;
        job  = rdbk_jobs.pop_front();
        cfg_gen(int'(job.slot.tbl), $urandom_range(0, 32));
        for (int w = 0; w < STAGE_WORDS; w++) img[32*w +: 32] = cfg_word(w);
        par  = 3'(cfg_stored_parity());
        back = job.slot;
        if (job.slot.tbl == TBL_ENTRY) begin
          back.tcam.word   = img[0 +: TCAM_BODY_W];
          back.tcam.parity = par[0];
          back.sact.body   = img[96 +: SACT_BODY_W];
          back.sact.parity = par[1];
          back.wact.body   = img[128 +: WACT_BODY_W];
          back.wact.parity = par[2];
          img[63*32 +: 32] = {29'd0, par};
        end else if (job.slot.tbl == TBL_START) begin
          back.start = img[0 +: $bits(start_t)];
        end else begin
          back.limits = img[0 +: $bits(limits_t)];
        end
        rdbk_bus.slot  <= back;
        rdbk_bus.valid <= 1'b1;
        rdbk_sent      <= img;
        rdbk_returned++;
      end
    end
  end

  // EVENT SOURCES
  bit traffic = 1'b0;
  bit burst   = 1'b0;

  function automatic logic [2:0] draw3();
    int r = $urandom_range(0, 9);
    return (r < 6) ? 3'd0 : (r < 8) ? 3'($urandom_range(1, 7)) : 3'd7;
  endfunction

  function automatic logic [1:0] draw2();
    int r = $urandom_range(0, 9);
    return (r < 6) ? 2'd0 : 2'($urandom_range(1, 3));
  endfunction

  // Up to four PTP or INT packets can leave in one egress beat
  bit         ptp_missed_hold  = 1'b0;
  logic [2:0] ptp_missed_level = '0;
  bit         int_missed_hold  = 1'b0;
  logic [2:0] int_missed_level = '0;

  function automatic logic [2:0] draw_missed();
    int r = $urandom_range(0, 9);
    return (r < 6) ? 3'd0 : (r < 9) ? 3'($urandom_range(1, 3)) : 3'd4;
  endfunction

  // Twelve stages of both lanes give up to 36 table parity detections a cycle
  localparam int PARITY_MAX = 3 * ppu_pkg::STAGES;

  int parity_wide_cycles = 0;

  function automatic int draw_parity();
    int r = $urandom_range(0, 9);
    return (r < 6) ? 0 : (r < 8) ? $urandom_range(1, 7) : (r < 9) ? $urandom_range(8, PARITY_MAX) : PARITY_MAX;
  endfunction

  initial begin
    evt_bus.pkts_in = '0; evt_bus.bus_idle_data = '0; evt_bus.bus_sop_open = '0; evt_bus.bus_eop_idle = '0;
    evt_bus.hq_overflow = '0; evt_bus.tbl_parity = '0; evt_bus.par_stage = '0; evt_bus.par_table = PT_TCAM;
    evt_bus.par_index = '0; evt_bus.phvs_out = '0; evt_bus.err_class = '0; evt_bus.pkts_out = '0;
    evt_bus.dp_err = '0; evt_bus.mau_mismatch = '0; evt_bus.drops = '0; evt_bus.par_bank = 1'b0;
    evt_bus.ptp_missed = '0; evt_bus.int_missed = '0;
    dcfg_bus.switch_done = 1'b0;
    forever begin
      @(negedge clk);
      evt_bus.pkts_in       <= traffic ? draw3() : burst ? 3'd3 : '0;
      evt_bus.bus_idle_data <= traffic ? draw3() : burst ? 3'd3 : '0;
      evt_bus.bus_sop_open  <= traffic ? draw3() : burst ? 3'd3 : '0;
      evt_bus.bus_eop_idle  <= traffic ? draw3() : burst ? 3'd3 : '0;
      evt_bus.hq_overflow   <= traffic ? draw3() : burst ? 3'd3 : '0;
      evt_bus.tbl_parity    <= traffic ? draw_parity() : burst ? PARITY_MAX : '0;
      evt_bus.pkts_out      <= traffic ? draw3() : burst ? 3'd3 : '0;
      evt_bus.phvs_out      <= traffic ? draw2() : burst ? 2'd1 : '0;
      evt_bus.dp_err        <= traffic ? draw2() : burst ? 2'd1 : '0;
      evt_bus.mau_mismatch  <= traffic ? draw2() : burst ? 2'd1 : '0;
      evt_bus.drops         <= traffic ? draw2() : burst ? 2'd1 : '0;
      evt_bus.ptp_missed    <= ptp_missed_hold ? ptp_missed_level : traffic ? draw_missed() : burst ? 3'd4 : '0;
      evt_bus.int_missed    <= int_missed_hold ? int_missed_level : traffic ? draw_missed() : burst ? 3'd4 : '0;
      for (int c = 0; c < ERR_CLASSES; c++) evt_bus.err_class[c] <= traffic ? draw2() : burst ? 2'd1 : '0;
      evt_bus.par_stage     <= 4'($urandom_range(0, 11));
      evt_bus.par_table     <= par_table_e'($urandom_range(0, 2));
      evt_bus.par_index     <= 5'($urandom);
      evt_bus.par_bank      <= 1'($urandom);
      dcfg_bus.switch_done  <= end_pulse || burst || (traffic && $urandom_range(0, 7) == 0);
      end_pulse = 1'b0;
    end
  end

  // REGISTER MODEL
  logic [31:0]               m_stage [STAGE_WORDS];
  logic [STAGE_WORDS*32-1:0] m_rdbk;
  bit                        m_rdbk_known;
  logic [31:0]               m_dp [2][DP_BANK_WORDS];
  logic [31:0]               m_count [COUNT_WORDS];
  logic [31:0]               m_ptp_staged;
  logic [63:0]               m_ptp_delay;
  logic [31:0]               m_ptp_bt;
  int                        ptp_delay_changes = 0;
  int                        ptp_bt_changes = 0;
  int                        ptp_partial_writes = 0;
  logic [31:0]               m_ts_delay;
  int                        ts_delay_changes = 0;
  int                        ts_partial_writes = 0;
  int                        int_missed_seen [5] = '{0, 0, 0, 0, 0};
  int                        int_clear_meets = 0;  // INT_MISSED cleared in a cycle with an event
  logic [6:0]                m_irq_status;
  logic [6:0]                m_irq_status_reg;  // IRQ_STATUS as read, a cycle behind the events
  logic [6:0]                m_irq_enable;
  logic                      m_irq_line;
  int                        irq_changes = 0;
  logic                      m_rdbk_valid;
  int                        m_rdbk_open;
  bit                        m_rdbk_cmd_next;
  logic [31:0]               m_parity_info;
  int                        m_switches;
  int                        m_forces;
  int                        parity_bank_reads [2] = '{0, 0};
  int                        switch_irq_reads = 0;
  int                        old_bank_refusals = 0;
  int unsigned               m_last_change;
  int unsigned               m_enable_change;
  bit                        m_aw;
  bit                        m_w;
  bit                        m_exec_next;
  bit                        m_exec_done;
  logic [15:0]               m_aw_addr;
  logic [31:0]               m_wdata;
  logic [3:0]                m_wstrb;
  logic [1:0]                m_exp_bresp;
  bit                        m_cmd_okay;
  bit                        m_ar;
  bit                        m_status_look;
  logic [15:0]               m_ar_addr;
  logic [31:0]               m_exp_rdata;
  logic [1:0]                m_exp_rresp;
  bit                        m_exact;
  int                        reads_checked = 0;
  int                        reads_skipped = 0;
  int                        quiet_reads = 0;
  int                        writes_checked = 0;
  logic [31:0]               last_rdata;
  logic [1:0]                last_rresp;
  logic [1:0]                last_bresp;

  // Pending CMD for the expected slot, recorded at exec
  exp_slot_t                 staged_entry;

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [STAGE_WORDS*32-1:0] stage_image();
    logic [STAGE_WORDS*32-1:0] img;
    for (int w = 0; w < STAGE_WORDS; w++) img[32*w +: 32] = m_stage[w];
    return img;
  endfunction

  // Expected outcome of a CMD against the staging model, from the command rules
  function automatic logic [1:0] cmd_outcome(logic [31:0] cmd, output exp_slot_t want);
    logic [1:0] op    = cmd[1:0];
    logic [1:0] tbl   = cmd[3:2];
    logic [2:0] parts = cmd[6:4];
    logic       bad   = cmd[7];
    logic [3:0] stage = cmd[11:8];
    logic [4:0] index = cmd[20:16];
    logic [STAGE_WORDS*32-1:0] img = stage_image();
    logic [31:0] mask = img[128 + 617 +: 32];
    want = staged_entry;
    want.slot = '0;
    if (op != 2'd1 && op != 2'd2) return SLVERR;
    if (tbl == 2'd3) return SLVERR;
    if (tbl != 2'd1 && (stage > 4'd11 || int'(stage) >= STAGES)) return SLVERR;
    if (tbl == 2'd0 && parts == 3'd0) return SLVERR;
    if (op == 2'd1 && tbl == 2'd0 && parts[2] && $countones(mask) > 16) return SLVERR;
    want.slot.op    = slot_op_e'(op);
    want.slot.tbl   = table_e'(tbl);
    want.slot.parts = parts;
    want.slot.stage = stage;
    want.slot.index = index;
    want.slot.bank  = cmd[12];
    if (op == 2'd1) begin
      want.slot.bad_parity  = bad;
      want.slot.tcam.word   = img[0 +: TCAM_BODY_W];
      want.slot.tcam.parity = (^img[0 +: TCAM_BODY_W]) ^ bad;
      want.slot.sact.body   = img[96 +: SACT_BODY_W];
      want.slot.sact.parity = (^img[96 +: SACT_BODY_W]) ^ bad;
      want.slot.wact.body   = img[128 +: WACT_BODY_W];
      want.slot.wact.parity = (^img[128 +: WACT_BODY_W]) ^ bad;
      want.slot.start       = img[0 +: $bits(start_t)];
      want.slot.limits      = img[0 +: $bits(limits_t)];
    end else begin
      want.named = 1'b0;
    end
    return OKAY;
  endfunction

  task automatic model_reset();
    for (int c = 0; c < COUNT_WORDS; c++) m_count[c] = '0;
    for (int w = 0; w < STAGE_WORDS; w++) m_stage[w] = '0;
    m_ptp_staged  = '0;
    m_ptp_delay   = '0;
    m_ptp_bt      = PTP_BT_INIT;
    m_ts_delay    = '0;
    m_irq_status  = '0;
    m_irq_status_reg = '0;
    m_irq_enable  = '0;
    m_irq_line    = 1'b0;
    m_rdbk_valid  = 1'b0;
    m_rdbk_open   = 0;
    m_rdbk_cmd_next = 1'b0;
    m_parity_info = '0;
    m_aw          = 1'b0;
    m_w           = 1'b0;
    m_exec_next   = 1'b0;
    m_exec_done   = 1'b0;
    m_ar          = 1'b0;
    m_status_look = 1'b0;
    exp_slots.delete();
    rdbk_jobs.delete();
    issued_once   = 1'b0;
  endtask

  // Model state after edge k stands for the block after cycle k.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      if (axi.awready || axi.wready || axi.arready || axi.bvalid || axi.rvalid || irq || slot_bus.req)
        fail("port active in reset");
    end else begin
      logic [6:0]  irq_event;
      logic [6:0]  irq_clear;
      bit          want_switch;
      bit          want_force;
      logic [COUNT_WORDS-1:0] cnt_clear;
      int          inc [COUNT_WORDS];
      bit          changed;
      irq_clear   = '0;
      cnt_clear   = '0;
      changed     = 1'b0;
      want_switch = 1'b0;
      want_force  = 1'b0;

      // interrupt line, registered from IRQ_STATUS and IRQ_ENABLE as they
      // stood in the previous cycle
      if (irq !== m_irq_line) fail($sformatf("irq %0d, expected %0d one cycle after status %h enable %h",
                                             irq, m_irq_line, m_irq_status_reg, m_irq_enable));
      if (|(m_irq_status_reg & m_irq_enable) != m_irq_line) irq_changes++;
      m_irq_line       = |(m_irq_status_reg & m_irq_enable);
      m_irq_status_reg = m_irq_status;

      // The deparser settings are those of the model before this cycle's write.
      if (dcfg_bus.ptp_delay !== m_ptp_delay)
        fail($sformatf("PTP delay to the deparser %h, expected %h", dcfg_bus.ptp_delay, m_ptp_delay));
      if (dcfg_bus.ptp_byte_time !== m_ptp_bt)
        fail($sformatf("PTP byte time to the deparser %h, expected %h", dcfg_bus.ptp_byte_time, m_ptp_bt));
      if (dcfg_bus.ts_egress_delay !== m_ts_delay)
        fail($sformatf("TS_EGRESS_DELAY to the deparser %h, expected %h", dcfg_bus.ts_egress_delay, m_ts_delay));

      // STATUS takes the bank bits in the cycle after its read address
      if (m_status_look) begin
        m_exp_rdata[4:1] = {dcfg_bus.loaded[1], dcfg_bus.loaded[0], dcfg_bus.pending, dcfg_bus.active};
        m_status_look    = 1'b0;
      end

      // a readback command counts from the cycle after its write executes
      if (m_rdbk_cmd_next) begin
        m_rdbk_cmd_next = 1'b0;
        m_rdbk_open++;
        m_rdbk_valid = 1'b0;
        changed      = 1'b1;
      end

      // write executed in this cycle
      if (m_exec_next) begin
        automatic kind_e       kind = classify(m_aw_addr);
        automatic logic [31:0] data = m_wdata & strobe_mask(m_wstrb);
        automatic int          word = int'(m_aw_addr[15:2]);
        exp_slot_t   want;
        m_exec_next = 1'b0;
        m_cmd_okay  = 1'b0;
        case (kind)
          K_STAGE: begin
            m_stage[word % 64] = (m_stage[word % 64] & ~strobe_mask(m_wstrb)) | data;
            m_exp_bresp = OKAY;
          end
          K_IRQ_ENABLE: begin
            m_irq_enable    = (m_irq_enable & ~strobe_mask(m_wstrb)) | data;
            m_exp_bresp     = OKAY;
            m_enable_change = cycle;
          end
          K_IRQ_STATUS: begin
            irq_clear   = data[6:0];
            m_exp_bresp = OKAY;
          end
          K_CNT_CLEAR: begin
            cnt_clear   = data[COUNT_WORDS-1:0];
            m_exp_bresp = OKAY;
          end
          K_PTP_LO: begin
            m_ptp_staged = (m_ptp_staged & ~strobe_mask(m_wstrb)) | data;
            m_exp_bresp  = OKAY;
            if (m_wstrb != 4'hF) ptp_partial_writes++;
          end
          K_PTP_HI: begin
            automatic logic [63:0] delay;
            delay = {(m_ptp_delay[63:32] & ~strobe_mask(m_wstrb)) | data, m_ptp_staged};
            if (delay != m_ptp_delay) ptp_delay_changes++;
            m_ptp_delay = delay;
            m_exp_bresp = OKAY;
            if (m_wstrb != 4'hF) ptp_partial_writes++;
          end
          K_PTP_BT: begin
            automatic logic [31:0] byte_time;
            byte_time = (m_ptp_bt & ~strobe_mask(m_wstrb)) | data;
            if (byte_time != m_ptp_bt) ptp_bt_changes++;
            m_ptp_bt    = byte_time;
            m_exp_bresp = OKAY;
          end
          K_TS_DELAY: begin
            automatic logic [31:0] ts_delay;
            ts_delay = (m_ts_delay & ~strobe_mask(m_wstrb)) | data;
            if (ts_delay != m_ts_delay) ts_delay_changes++;
            m_ts_delay  = ts_delay;
            m_exp_bresp = OKAY;
            if (m_wstrb != 4'hF && m_wstrb != 4'h0) ts_partial_writes++;
          end
          K_DP_CTRL: begin
            automatic int outcome = cfg_ctrl_outcome(int'(data), int'(dcfg_bus.pending));
            m_exp_bresp = outcome[0] ? SLVERR : OKAY;
            want_switch = outcome[1];
            want_force  = outcome[2];
            if (want_switch) m_switches++;
            if (want_force) m_forces++;
          end
          K_DP: begin
            automatic int bank = int'(m_aw_addr[11]);
            automatic int dpw  = int'(m_aw_addr[10:2]);
            if (cfg_dp_write_refused(bank, int'(dcfg_bus.pending), int'(dcfg_bus.active)) != 0) begin
              m_exp_bresp = SLVERR;
            end else begin
              m_dp[bank][dpw] = (m_dp[bank][dpw] & ~strobe_mask(m_wstrb)) | data;
              m_exp_bresp = OKAY;
            end
          end
          K_CMD: begin
            m_exp_bresp = cmd_outcome(data, want);
            if (m_exp_bresp == OKAY && cfg_cmd_bank_refused(int'(data), int'(dcfg_bus.pending),
                                                            int'(dcfg_bus.active)) != 0) begin
              m_exp_bresp = SLVERR;
              old_bank_refusals++;
            end
            if (m_exp_bresp == OKAY) begin
              exp_slots.push_back(want);
              m_cmd_okay = 1'b1;
              if (data[1:0] == 2'd2) m_rdbk_cmd_next = 1'b1;
            end
          end
          default: m_exp_bresp = SLVERR;
        endcase
      end

      // Switch and force requests only in the cycle a DP_CTRL write executes
      if (dcfg_bus.switch_req !== want_switch)
        fail($sformatf("switch request %0d, expected %0d", dcfg_bus.switch_req, want_switch));
      if (dcfg_bus.force_req !== want_force)
        fail($sformatf("force-complete request %0d, expected %0d", dcfg_bus.force_req, want_force));

      // handshakes at this edge
      if (axi.awvalid && axi.awready) begin
        if (m_aw) fail("second write address taken before the response");
        m_aw      = 1'b1;
        m_aw_addr = axi.awaddr;
      end
      if (axi.wvalid && axi.wready) begin
        if (m_w) fail("second write data taken before the response");
        m_w     = 1'b1;
        m_wdata = axi.wdata;
        m_wstrb = axi.wstrb;
      end
      if (m_aw && m_w && !m_exec_done) begin
        m_exec_next = 1'b1;
        m_exec_done = 1'b1;
      end
      if (axi.bvalid && axi.bready) begin
        if (!m_exec_done || m_exec_next) fail("write response before the write");
        if (axi.bresp !== m_exp_bresp)
          fail($sformatf("bresp %0d, expected %0d for address %h data %h", axi.bresp, m_exp_bresp, m_aw_addr, m_wdata));
        if (m_cmd_okay && exp_slots.size() != 0) fail("CMD answered before its slot issued");
        writes_checked++;
        last_bresp  = axi.bresp;
        m_aw        = 1'b0;
        m_w         = 1'b0;
        m_exec_done = 1'b0;
      end

      // events of this cycle
      inc[CNT_PKTS_IN]       = int'(evt_bus.pkts_in);
      inc[CNT_PHVS_OUT]      = int'(evt_bus.phvs_out);
      inc[CNT_PKTS_OUT]      = int'(evt_bus.pkts_out);
      inc[CNT_HQ_OVERFLOW]   = int'(evt_bus.hq_overflow);
      inc[CNT_BUS_IDLE_DATA] = int'(evt_bus.bus_idle_data);
      inc[CNT_BUS_SOP_OPEN]  = int'(evt_bus.bus_sop_open);
      inc[CNT_BUS_EOP_IDLE]  = int'(evt_bus.bus_eop_idle);
      for (int c = 0; c < ERR_CLASSES; c++) inc[7 + c] = int'(evt_bus.err_class[c]);
      inc[CNT_DP_ERR]        = int'(evt_bus.dp_err);
      inc[CNT_MAU_MISMATCH]  = int'(evt_bus.mau_mismatch);
      inc[CNT_DROPS]         = int'(evt_bus.drops);
      inc[CNT_TBL_PARITY]    = int'(evt_bus.tbl_parity);
      inc[CNT_PTP_MISSED]    = int'(evt_bus.ptp_missed);
      inc[INT_MISSED]        = int'(evt_bus.int_missed);
      if (inc[CNT_TBL_PARITY] > 7) parity_wide_cycles++;
      if (inc[INT_MISSED] <= 4) int_missed_seen[inc[INT_MISSED]]++;
      else fail($sformatf("bench drove %0d INT_MISSED events in one cycle", inc[INT_MISSED]));
      if (cnt_clear[INT_MISSED] && inc[INT_MISSED] != 0) int_clear_meets++;
      for (int c = 0; c < COUNT_WORDS; c++) begin
        if (cnt_clear[c] || inc[c] != 0) changed = 1'b1;
        m_count[c] = cnt_clear[c] ? 32'(inc[c]) : m_count[c] + 32'(inc[c]);
      end
      irq_event[0] = |evt_bus.tbl_parity;
      irq_event[1] = |evt_bus.mau_mismatch;
      irq_event[2] = |evt_bus.dp_err;
      irq_event[3] = |{evt_bus.bus_idle_data, evt_bus.bus_sop_open, evt_bus.bus_eop_idle};
      irq_event[4] = |evt_bus.hq_overflow;
      irq_event[5] = 1'b0;
      irq_event[6] = dcfg_bus.switch_done;

      // Every return fills the buffer, and only the return of the latest
      // command sets the status bits.
      if (rdbk_bus.valid) begin
        m_rdbk       = rdbk_sent;
        m_rdbk_known = 1'b1;
        changed      = 1'b1;
        if (m_rdbk_open == 0) fail("readback returned with no readback command open");
        else m_rdbk_open--;
        if (m_rdbk_open == 0) begin
          m_rdbk_valid = 1'b1;
          irq_event[5] = 1'b1;
        end
      end

      if (irq_event != 0 || irq_clear != 0) changed = 1'b1;
      m_irq_status = (m_irq_status & ~irq_clear) | irq_event;
      if (|evt_bus.tbl_parity) begin
        m_parity_info = cfg_parity_info(int'(evt_bus.par_stage), int'(evt_bus.par_table),
                                        int'(evt_bus.par_index), int'(evt_bus.par_bank));
      end
      if (changed) m_last_change = cycle;

      // reads
      if (axi.arvalid && axi.arready) begin
        automatic kind_e kind = classify(axi.araddr);
        automatic int    word = int'(axi.araddr[15:2]);
        if (m_ar) fail("second read address taken before the data");
        m_ar        = 1'b1;
        m_ar_addr   = axi.araddr;
        m_exact     = 1'b1;
        m_exp_rresp = OKAY;
        case (kind)
          K_ID:          m_exp_rdata = 32'h5050_5531;
          K_STATUS: begin
            m_exp_rdata   = {27'd0, 4'd0, m_rdbk_valid};
            m_exact       = (cycle - m_last_change > 3);
            m_status_look = 1'b1;
          end
          K_IRQ_STATUS:  m_exp_rdata = {25'd0, m_irq_status_reg};
          K_IRQ_ENABLE:  m_exp_rdata = {25'd0, m_irq_enable};
          K_PARITY_INFO: begin
            m_exp_rdata = m_parity_info;
            m_exact     = (cycle - m_last_change > 3);
          end
          K_STAGE:       m_exp_rdata = m_stage[word % 64];
          K_RDBK: begin
            m_exp_rdata = m_rdbk[32*(word % 64) +: 32];
            m_exact     = m_rdbk_known;
          end
          K_PTP_LO:      m_exp_rdata = m_ptp_delay[31:0];
          K_PTP_HI:      m_exp_rdata = m_ptp_delay[63:32];
          K_PTP_BT:      m_exp_rdata = m_ptp_bt;
          K_TS_DELAY:    m_exp_rdata = m_ts_delay;
          K_COUNT: begin
            m_exp_rdata = m_count[word - 'h100];
            m_exact     = (cycle - m_last_change > 3);
          end
          K_DP: begin
            m_exp_rdata = m_dp[int'(axi.araddr[11])][int'(axi.araddr[10:2])];
            m_exact     = !(m_aw && m_w);
          end
          K_NONE: begin
            m_exp_rdata = 'x;
            m_exp_rresp = SLVERR;
          end
          default:       m_exp_rdata = '0;
        endcase
      end
      if (axi.rvalid && axi.rready) begin
        if (!m_ar) fail("read data without a read");
        last_rdata = axi.rdata;
        last_rresp = axi.rresp;
        if (axi.rresp !== m_exp_rresp) fail($sformatf("rresp %0d, expected %0d", axi.rresp, m_exp_rresp));
        if (m_exp_rresp == OKAY) begin
          if (m_exact) begin
            reads_checked++;
            if (axi.rdata !== m_exp_rdata) fail($sformatf("read data %h, expected %h", axi.rdata, m_exp_rdata));
            if (classify(m_ar_addr) == K_PARITY_INFO && m_exp_rdata[31]) parity_bank_reads[m_exp_rdata[16]]++;
            if (classify(m_ar_addr) == K_IRQ_STATUS && m_exp_rdata[6]) switch_irq_reads++;
          end else begin
            reads_skipped++;
          end
        end
        m_ar = 1'b0;
      end

      // interrupt line, once the pipeline has settled
      if (cycle - m_last_change > 4 && cycle - m_enable_change > 1 && !m_exec_next && !(m_aw && m_w)) begin
        if (irq !== |(m_irq_status & m_irq_enable)) fail($sformatf("irq %0d with status %h enable %h", irq, m_irq_status, m_irq_enable));
      end
    end
  end

  // AXI MASTER
  int delay_max = 3;

  initial begin
    axi.awvalid = 1'b0; axi.awaddr = '0; axi.awprot = '0;
    axi.wvalid  = 1'b0; axi.wdata  = '0; axi.wstrb  = '0;
    axi.bready  = 1'b0;
    axi.arvalid = 1'b0; axi.araddr = '0; axi.arprot = '0;
    axi.rready  = 1'b0;
  end

  task automatic aw_send(logic [15:0] addr);
    repeat ($urandom_range(0, delay_max)) @(negedge clk);
    @(negedge clk);
    axi.awaddr  <= addr;
    axi.awprot  <= 3'($urandom);
    axi.awvalid <= 1'b1;
    do @(posedge clk); while (!axi.awready);
    @(negedge clk);
    axi.awvalid <= 1'b0;
    axi.awaddr  <= 16'($urandom);
  endtask

  task automatic w_send(logic [31:0] data, logic [3:0] strb);
    repeat ($urandom_range(0, delay_max)) @(negedge clk);
    @(negedge clk);
    axi.wdata  <= data;
    axi.wstrb  <= strb;
    axi.wvalid <= 1'b1;
    do @(posedge clk); while (!axi.wready);
    @(negedge clk);
    axi.wvalid <= 1'b0;
    axi.wdata  <= $urandom;
  endtask

  task automatic b_take(output logic [1:0] resp);
    if ($urandom_range(0, 1) == 0) begin
      @(negedge clk);
      axi.bready <= 1'b1;
      do @(posedge clk); while (!axi.bvalid);
    end else begin
      do @(posedge clk); while (!axi.bvalid);
      repeat ($urandom_range(0, delay_max)) @(negedge clk);
      @(negedge clk);
      axi.bready <= 1'b1;
      @(posedge clk);
      if (!axi.bvalid) fail("bvalid dropped before bready");
    end
    resp = axi.bresp;
    @(negedge clk);
    axi.bready <= 1'b0;
  endtask

  task automatic axi_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    write_open = 1'b1;
    if ($urandom_range(0, 1)) begin
      fork
        aw_send(addr);
        w_send(data, strb);
      join
    end else begin
      fork
        w_send(data, strb);
        aw_send(addr);
      join
    end
    b_take(resp);
    write_open = 1'b0;
  endtask

  task automatic axi_read(logic [15:0] addr, output logic [31:0] data);
    repeat ($urandom_range(0, delay_max)) @(negedge clk);
    @(negedge clk);
    axi.araddr  <= addr;
    axi.arprot  <= 3'($urandom);
    axi.arvalid <= 1'b1;
    do @(posedge clk); while (!axi.arready);
    @(negedge clk);
    axi.arvalid <= 1'b0;
    axi.araddr  <= 16'($urandom);
    if ($urandom_range(0, 1) == 0) begin
      axi.rready <= 1'b1;
      do @(posedge clk); while (!axi.rvalid);
    end else begin
      do @(posedge clk); while (!axi.rvalid);
      repeat ($urandom_range(0, delay_max)) @(negedge clk);
      @(negedge clk);
      axi.rready <= 1'b1;
      @(posedge clk);
      if (!axi.rvalid) fail("rvalid dropped before rready");
    end
    data = axi.rdata;
    @(negedge clk);
    axi.rready <= 1'b0;
  endtask

  task automatic read_check(logic [15:0] addr);
    logic [31:0] data;
    axi_read(addr, data);
  endtask

  task automatic phase(string name);
    $display("cfg: %s from cycle %0d", name, cycle);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // STAGING HELPERS
  logic [STAGE_WORDS*32-1:0] gen_img;

  // Draws an entry in C and keeps its words and named fields for the next CMD.
  task automatic draw_entry(int table_sel, int mask_bits);
    cfg_gen(table_sel, mask_bits);
    for (int w = 0; w < STAGE_WORDS; w++) gen_img[32*w +: 32] = cfg_word(w);
    staged_entry.named = 1'b1;
    for (int f = 0; f < 15; f++) staged_entry.fields[f] = cfg_field(f);
    if (table_sel == 0) begin
      if ((^gen_img[0 +: TCAM_BODY_W]) != cfg_parity(0)) fail("tcam image parity disagrees with its fields");
      if ((^gen_img[96 +: SACT_BODY_W]) != cfg_parity(1)) fail("short action image parity disagrees with its fields");
      if ((^gen_img[128 +: WACT_BODY_W]) != cfg_parity(2)) fail("wide action image parity disagrees with its fields");
    end
  endtask

  task automatic load_staging(int first, int count);
    for (int w = first; w < first + count; w++) axi_write(A_STAGE + 16'(4 * w), gen_img[32*w +: 32]);
  endtask

  task automatic command(int op, int table_sel, int parts, int bad_par, int stage, int index, int bank = 0);
    axi_write(A_CMD, cfg_cmd_word(op, table_sel, parts, bad_par, stage, index, bank));
  endtask

  // TESTS
  // A write and a read offered together from a negative edge, both required
  // to be accepted at the next edge
  task automatic write_with_read(logic [15:0] waddr, logic [31:0] wdata, logic [15:0] raddr,
                                 string refusal, output logic [31:0] rdata);
    axi.awvalid <= 1'b1;
    axi.awaddr  <= waddr;
    axi.wvalid  <= 1'b1;
    axi.wdata   <= wdata;
    axi.wstrb   <= 4'hF;
    axi.arvalid <= 1'b1;
    axi.araddr  <= raddr;
    axi.bready  <= 1'b1;
    axi.rready  <= 1'b1;
    @(posedge clk);
    if (!(axi.awready && axi.wready && axi.arready)) fail(refusal);
    @(negedge clk);
    axi.awvalid <= 1'b0;
    axi.wvalid  <= 1'b0;
    axi.arvalid <= 1'b0;
    fork
      begin
        do @(posedge clk); while (!axi.rvalid);
        rdata = axi.rdata;
      end
      begin
        do @(posedge clk); while (!axi.bvalid);
      end
    join
    @(negedge clk);
    axi.bready <= 1'b0;
    axi.rready <= 1'b0;
  endtask

  task automatic first_cycle_access(logic [31:0] enable_value);
    logic [31:0] data;
    @(negedge clk);
    rst_n <= 1'b1;
    write_with_read(A_IRQ_ENABLE, enable_value, A_ID, "request refused in the first cycle after reset",
                    data);
    axi_read(A_IRQ_ENABLE, data);
  endtask

  task automatic check_reset_values();
    idle(6);
    read_check(A_ID);
    read_check(A_STATUS);
    read_check(A_IRQ_STATUS);
    read_check(A_IRQ_ENABLE);
    read_check(A_PARITY_INFO);
    read_check(A_DP_CTRL);
    read_check(A_CNT_CLEAR);
    read_check(A_CMD);
    read_check(A_PTP_LO);
    read_check(A_PTP_HI);
    read_check(A_PTP_BT);
    read_check(A_TS_DELAY);
    for (int c = 0; c < COUNT_WORDS; c++) read_check(A_COUNT + 16'(4 * c));
  endtask

  task automatic test_map(int count);
    for (int n = 0; n < count; n++) begin
      logic [15:0] addr;
      int          pick = $urandom_range(0, 5);
      case (pick)
        0: addr = 16'($urandom_range(0, 16'h003F));
        1: addr = 16'($urandom_range(16'h0040, 16'h0FFF));
        2: addr = 16'($urandom_range(16'h1000, 16'h1FFF));
        3: addr = 16'($urandom_range(16'h0200, 16'h02FF));
        4: addr = 16'($urandom_range(16'h03F0, 16'h0450));
        default: addr = 16'($urandom);
      endcase
      case (classify(addr))
        K_CMD, K_DP_CTRL, K_CNT_CLEAR, K_IRQ_STATUS, K_IRQ_ENABLE, K_STAGE, K_DP: begin
          read_check(addr);
        end
        default: begin
          if ($urandom_range(0, 1)) read_check(addr);
          else axi_write(addr, $urandom, 4'($urandom));
        end
      endcase
    end
  endtask

  task automatic test_staging(int count);
    for (int n = 0; n < count; n++) begin
      logic [15:0] addr = A_STAGE + 16'(4 * $urandom_range(0, 63)) + 16'($urandom_range(0, 3));
      axi_write(addr, $urandom, 4'($urandom));
      if ($urandom_range(0, 2) == 0) read_check(addr);
    end
    for (int w = 0; w < STAGE_WORDS; w++) read_check(A_STAGE + 16'(4 * w));
    for (int n = 0; n < 8; n++) begin
      axi_write(A_IRQ_ENABLE, $urandom, 4'($urandom));
      read_check(A_IRQ_ENABLE);
    end
  endtask

  // Read and write of one register accepted at the same edge
  task automatic same_cycle(logic [15:0] addr, logic [31:0] data);
    logic [31:0] old_value;
    logic [31:0] got;
    axi_read(addr, old_value);
    @(negedge clk);
    write_with_read(addr, data, addr, "idle port refused a request", got);
    if (got !== old_value) fail($sformatf("same-cycle read of %h gave %h, not the old %h", addr, got, old_value));
    read_check(addr);
  endtask

  task automatic quiet_check();
    traffic = 1'b0;
    idle(8);
    read_check(A_IRQ_STATUS);
    read_check(A_STATUS);
    read_check(A_PARITY_INFO);
    for (int c = 0; c < COUNT_WORDS; c++) read_check(A_COUNT + 16'(4 * c));
    quiet_reads++;
  endtask

  // An event burst one cycle before, in, or after the cycle a clear takes effect
  task automatic collide(logic [15:0] addr, logic [31:0] data, int offset);
    traffic = 1'b0;
    idle(6);
    @(posedge clk);
    burst = (offset == -1);
    @(negedge clk);
    axi.awvalid <= 1'b1;
    axi.awaddr  <= addr;
    axi.wvalid  <= 1'b1;
    axi.wdata   <= data;
    axi.wstrb   <= 4'hF;
    axi.bready  <= 1'b1;
    @(posedge clk);
    if (!(axi.awready && axi.wready)) fail("idle port refused a write");
    burst = (offset == 0);
    @(negedge clk);
    axi.awvalid <= 1'b0;
    axi.wvalid  <= 1'b0;
    @(posedge clk);
    burst = (offset == 1);
    @(posedge clk);
    burst = 1'b0;
    while (!axi.bvalid) @(posedge clk);
    @(negedge clk);
    axi.bready <= 1'b0;
    quiet_check();
  endtask

  // The interrupt line after an event, an enable, a disable and a W1C clear
  task automatic irq_timing();
    traffic = 1'b0;
    axi_write(A_IRQ_ENABLE, 32'h0);
    axi_write(A_IRQ_STATUS, 32'h7F);
    for (int b = 0; b < 7; b++) begin
      if (b == 5) continue;  // readback done has its own test
      @(posedge clk);
      burst = 1'b1;
      @(posedge clk);
      burst = 1'b0;
      idle(4);
      axi_write(A_IRQ_ENABLE, 32'(1 << b));
      idle(3);
      if (irq !== 1'b1) fail($sformatf("irq low with status bit %0d enabled", b));
      axi_write(A_IRQ_ENABLE, 32'h0);
      idle(3);
      if (irq !== 1'b0) fail("irq high with nothing enabled");
      axi_write(A_IRQ_ENABLE, 32'(1 << b));
      axi_write(A_IRQ_STATUS, 32'h7F);
      idle(3);
      if (irq !== 1'b0) fail("irq high after the status was cleared");
    end
    axi_write(A_IRQ_ENABLE, 32'h0);
    quiet_check();
  endtask

  task automatic test_events(int rounds);
    for (int r = 0; r < rounds; r++) begin
      traffic = 1'b1;
      axi_write(A_IRQ_ENABLE, $urandom);
      idle($urandom_range(5, 40));
      for (int n = 0; n < 4; n++) begin
        case ($urandom_range(0, 2))
          0: axi_write(A_CNT_CLEAR, $urandom, 4'($urandom));
          1: axi_write(A_IRQ_STATUS, $urandom, 4'($urandom));
          default: read_check(A_COUNT + 16'(4 * $urandom_range(0, COUNT_WORDS - 1)));
        endcase
      end
      quiet_check();
      axi_write(A_IRQ_STATUS, $urandom);
      axi_write(A_CNT_CLEAR, 32'h0003FFFF);
      quiet_check();
    end
  endtask

  // A program write with some strobes low keeps the other bytes of the word.
  task automatic dp_merge_check();
    logic [15:0] addr;
    @(negedge clk);
    dcfg_bus.active  <= 1'b0;
    dcfg_bus.pending <= 1'b0;
    addr = A_DP1 + 16'(4 * $urandom_range(0, DP_BANK_WORDS - 1));
    axi_write(addr, 32'hFFFF_FFFF);
    axi_write(addr, 32'h0000_0000, 4'b0101);
    expect_read(addr, 32'hFF00_FF00, "program word after a write of bytes 0 and 2");
    axi_write(addr, 32'h1234_5678, 4'b1000);
    expect_read(addr, 32'h1200_FF00, "program word after a write of byte 3");
  endtask

  task automatic test_dp(int count);
    auto_end = 1'b0;
    for (int n = 0; n < count; n++) begin
      logic [15:0] addr;
      @(negedge clk);
      if ($urandom_range(0, 4) == 0) begin
        dcfg_bus.active  <= 1'($urandom);
        dcfg_bus.pending <= ($urandom_range(0, 3) == 0);
        dcfg_bus.loaded  <= 2'($urandom);
        idle(1);
        read_check(A_STATUS);
      end
      addr = (($urandom_range(0, 1) ? A_DP1 : A_DP0) + 16'(4 * $urandom_range(0, DP_BANK_WORDS - 1)));
      case ($urandom_range(0, 4))
        0: axi_write(addr, $urandom, 4'hF);
        1: axi_write(addr, $urandom, 4'($urandom));
        2: axi_write(A_DP_CTRL, $urandom, 4'($urandom));
        3: command($urandom_range(1, 2), 0, 7, 0, 0, n % 32, $urandom_range(0, 1));
        default: read_check(addr);
      endcase
    end
    for (int w = 0; w < DP_BANK_WORDS; w += 7) begin
      read_check(A_DP0 + 16'(4 * w));
      read_check(A_DP1 + 16'(4 * w));
    end
    dp_merge_check();
    if (switch_count != m_switches) fail($sformatf("%0d switch requests, expected %0d", switch_count, m_switches));
    if (force_count != m_forces) fail($sformatf("%0d force-complete requests, expected %0d", force_count, m_forces));
    @(negedge clk);
    dcfg_bus.pending <= 1'b0;
    auto_end = 1'b1;
  endtask

  // BANK RULES
  // Expected responses below are the rules of the specification, written
  // out, on top of the register model's own check of every response.
  task automatic bank_command(int op, int table_sel, int bank, logic [1:0] want, string what);
    int issued_before = issues;
    command(op, table_sel, 7, 0, 0, 5, bank);
    if (last_bresp !== want) fail($sformatf("%s answered %0d, expected %0d", what, last_bresp, want));
    if (issues - issued_before != ((want == OKAY) ? 1 : 0)) fail($sformatf("%s sent %0d slots", what, issues - issued_before));
  endtask

  task automatic bank_write(logic [15:0] addr, logic [31:0] data, logic [1:0] want, string what);
    int switches = switch_count;
    int forces   = force_count;
    axi_write(addr, data);
    if (last_bresp !== want) fail($sformatf("%s answered %0d, expected %0d", what, last_bresp, want));
    if (addr == A_DP_CTRL) begin
      if (switch_count - switches != ((want == OKAY && data[0]) ? 1 : 0))
        fail($sformatf("%s gave %0d switch requests", what, switch_count - switches));
      if (force_count - forces != ((want == OKAY && data[1]) ? 1 : 0))
        fail($sformatf("%s gave %0d force-complete requests", what, force_count - forces));
    end
  endtask

  task automatic test_banks(int rounds);
    logic [31:0] data;
    int          old;
    int          word;
    hold_switch = 1'b1;
    draw_entry(0, 8);
    load_staging(0, 27);

    // No switch pending: either bank can be committed and read back
    old = int'(dcfg_bus.active);
    for (int b = 0; b < 2; b++) begin
      bank_command(1, 0, b, OKAY, $sformatf("commit to bank %0d", b));
      bank_command(2, 0, b, OKAY, $sformatf("readback of bank %0d", b));
    end
    bank_write(A_DP_CTRL, 32'h2, SLVERR, "force-complete with no switch pending");
    bank_write(A_DP_CTRL, 32'h3, SLVERR, "switch and force-complete together");
    bank_write(A_DP_CTRL, 32'h0, OKAY, "empty DP_CTRL write");
    bank_write(((old == 0) ? A_DP1 : A_DP0) + 16'(4 * $urandom_range(0, DP_BANK_WORDS - 1)), $urandom, OKAY,
               "standby program write");

    // Switch, held open
    bank_write(A_DP_CTRL, 32'h1, OKAY, "switch request");
    idle(2);
    axi_read(A_STATUS, data);
    if (data[2] !== 1'b1 || int'(data[1]) == old) fail($sformatf("STATUS %h after a switch from bank %0d", data, old));

    bank_command(1, 0, old, SLVERR, "entry commit to the old bank while pending");
    bank_command(1, 1, old, SLVERR, "start entry commit to the old bank while pending");
    bank_command(1, 2, old, SLVERR, "limits commit to the old bank while pending");
    bank_command(1, 0, 1 - old, OKAY, "commit to the active bank while pending");
    bank_command(2, 0, old, OKAY, "readback of the old bank while pending");
    bank_command(2, 1, 1 - old, OKAY, "readback of the active bank while pending");
    word = $urandom_range(0, DP_BANK_WORDS - 1);
    bank_write(A_DP0 + 16'(4 * word), $urandom, SLVERR, "bank 0 program write while pending");
    bank_write(A_DP1 + 16'(4 * word), $urandom, SLVERR, "bank 1 program write while pending");
    bank_write(A_DP_CTRL, 32'h1, SLVERR, "switch request while pending");
    bank_write(A_DP_CTRL, 32'h3, SLVERR, "both DP_CTRL bits while pending");
    bank_write(A_DP_CTRL, 32'h0, OKAY, "empty DP_CTRL write while pending");
    bank_write(A_DP_CTRL, 32'h2, OKAY, "force-complete while pending");
    bank_write(A_DP_CTRL, 32'hFFFF_FFFE, OKAY, "force-complete with the other bits set");
    read_check(A_STATUS);

    // The switch ends and sets IRQ_STATUS bit 6
    axi_write(A_IRQ_STATUS, 32'h40);
    hold_switch = 1'b0;
    wait (!dcfg_bus.pending);
    idle(6);
    axi_read(A_IRQ_STATUS, data);
    if (data[6] !== 1'b1) fail("IRQ_STATUS bit 6 clear after a switch ended");
    axi_write(A_IRQ_STATUS, 32'h40);
    axi_read(A_IRQ_STATUS, data);
    if (data[6] !== 1'b0) fail("IRQ_STATUS bit 6 not cleared by its W1C");

    // The old bank is now the standby bank
    bank_command(1, 0, old, OKAY, "commit to the standby bank after the switch");
    bank_write(A_DP_CTRL, 32'h2, SLVERR, "force-complete after the switch ended");
    bank_write((old ? A_DP1 : A_DP0) + 16'(4 * word), $urandom, OKAY, "standby program write after the switch");
    bank_write((old ? A_DP0 : A_DP1) + 16'(4 * word), $urandom, SLVERR, "active program write after the switch");
    read_check((old ? A_DP1 : A_DP0) + 16'(4 * word));

    // Random bank requests while switches open and end by themselves. The
    // staged entry is checked by bits only, as the tables vary.
    staged_entry.named = 1'b0;
    for (int n = 0; n < rounds; n++) begin
      logic [15:0] addr;
      addr = (($urandom_range(0, 1) ? A_DP1 : A_DP0) + 16'(4 * $urandom_range(0, DP_BANK_WORDS - 1)));
      case ($urandom_range(0, 6))
        0: axi_write(A_DP_CTRL, 32'($urandom_range(0, 3)));
        1: axi_write(A_DP_CTRL, $urandom, 4'($urandom));
        2: command(1, $urandom_range(0, 2), 7, 0, 0, n % 32, $urandom_range(0, 1));
        3: command(2, $urandom_range(0, 2), 7, 0, 0, n % 32, $urandom_range(0, 1));
        4: axi_write(addr, $urandom, 4'($urandom));
        5: read_check(A_STATUS);
        default: idle($urandom_range(1, 40));
      endcase
    end
    wait (!dcfg_bus.pending);
    idle(6);
    read_check(A_STATUS);
    read_check(A_IRQ_STATUS);
  endtask

  task automatic test_commits(int count);
    for (int n = 0; n < count; n++) begin
      int table_sel = ($urandom_range(0, 5) == 0) ? 3 : $urandom_range(0, 2);
      int over      = ($urandom_range(0, 3) == 0);
      int op        = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 3) : 1;
      int stage     = ($urandom_range(0, 7) == 0) ? $urandom_range(STAGES, 15) : $urandom_range(0, STAGES - 1);
      int parts     = ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(1, 7);
      draw_entry(table_sel == 3 ? 0 : table_sel, over ? $urandom_range(17, 32) : $urandom_range(0, 16));
      if (table_sel == 0 || table_sel == 3) load_staging(0, 27);
      else if (table_sel == 1) load_staging(0, 9);
      else load_staging(0, 1);
      command(op, table_sel, parts, $urandom_range(0, 1), stage, $urandom_range(0, 31), $urandom_range(0, 1));
    end
  endtask

  // Commits at the highest rate, each followed at once by the next entry
  task automatic test_back_to_back(int count);
    int saved_delay = delay_max;
    int saved_grant = grant_pct;
    delay_max = 0;
    grant_pct = 100;
    min_gap   = 1000;
    for (int n = 0; n < count; n++) begin
      draw_entry(0, $urandom_range(0, 16));
      load_staging(0, 27);
      command(1, 0, 7, n % 2, STAGES - 1, n % 32);
    end
    for (int n = 0; n < count; n++) command(1, 0, 7, 0, n % STAGES, 31);
    if (min_gap != SLOT_GAP) fail($sformatf("closest slots %0d cycles apart, expected exactly %0d", min_gap, SLOT_GAP));
    delay_max = saved_delay;
    grant_pct = saved_grant;
  endtask

  task automatic test_readback(int count);
    logic [31:0] data;
    for (int n = 0; n < count; n++) begin
      int table_sel = $urandom_range(0, 2);
      int waits     = 0;
      rdbk_delay_min = 20;
      rdbk_delay_max = 40;
      command(2, table_sel, $urandom_range(1, 7), 0, $urandom_range(0, STAGES - 1), $urandom_range(0, 31),
              $urandom_range(0, 1));
      axi_read(A_STATUS, data);
      if (data[0]) fail("readback valid still set after a new readback");
      do begin
        idle(4);
        axi_read(A_STATUS, data);
        waits++;
      end while (!data[0] && waits < 50);
      if (!data[0]) fail("readback never arrived");
      idle(4);
      read_check(A_IRQ_STATUS);
      for (int w = 0; w < STAGE_WORDS; w++) read_check(A_RDBK + 16'(4 * w));
    end

    // Two readbacks in flight, the buffer keeps the later one
    rdbk_delay_min = 40;
    rdbk_delay_max = 60;
    command(2, 0, 7, 0, 3 % STAGES, 4);
    rdbk_delay_min = 1;
    rdbk_delay_max = 5;
    command(2, 1, 1, 0, 0, 0);
    idle(120);
    read_check(A_STATUS);
    for (int w = 0; w < 10; w++) read_check(A_RDBK + 16'(4 * w));
    read_check(A_RDBK + 16'(4 * 63));
    rdbk_delay_min = 1;
    rdbk_delay_max = 30;
  endtask

  // Readbacks at the slot rate with the lane latency, so that several are in
  // flight, and the status read between every two arrivals
  task automatic readbacks_in_flight(int count);
    int          saved_delay = delay_max;
    int          saved_grant = grant_pct;
    int          first;
    logic [31:0] status;
    logic [31:0] irq_bits;
    delay_max      = 0;
    grant_pct      = 100;
    rdbk_delay_min = LANE_LATENCY;
    rdbk_delay_max = LANE_LATENCY;
    axi_write(A_IRQ_STATUS, 32'h20);
    first = rdbk_returned;
    for (int n = 0; n < count; n++) command(2, n % 3, 7, 0, n % STAGES, 3 * n);
    if (rdbk_returned != first) fail("a readback returned before the last one was issued");
    for (int n = 1; n <= count; n++) begin
      wait (rdbk_returned >= first + n);
      idle(3);
      axi_read(A_STATUS, status);
      axi_read(A_IRQ_STATUS, irq_bits);
      if (rdbk_returned != first + n) fail("status reads did not fit between two readback arrivals");
      if (status[0] !== (n == count))
        fail($sformatf("readback valid %0d after %0d of %0d readbacks returned", status[0], n, count));
      if (irq_bits[5] !== (n == count))
        fail($sformatf("readback done interrupt %0d after %0d of %0d readbacks returned", irq_bits[5], n, count));
    end
    for (int w = 0; w < STAGE_WORDS; w++) read_check(A_RDBK + 16'(4 * w));
    delay_max      = saved_delay;
    grant_pct      = saved_grant;
    rdbk_delay_min = 1;
    rdbk_delay_max = 30;
  endtask

  // A commit with the staging buffer as reset left it
  task automatic commit_after_reset(int stage, int index);
    staged_entry.named = 1'b0;
    command(1, 0, 7, 0, stage, index);
    if (last_bresp !== OKAY) fail($sformatf("commit after reset answered %0d", last_bresp));
    if (last_issued.op !== SLOT_COMMIT || last_issued.tcam !== '0 || last_issued.sact !== '0 ||
        last_issued.wact !== '0 || last_issued.start !== '0 || last_issued.limits !== '0)
      fail("commit after reset did not carry all-zero parts with good parity");
  endtask

  // Every op, table and stage number once. A stage that is not built is
  // refused like one above 11, except for the start entry, which has none.
  task automatic test_stage_numbers();
    int refused_unbuilt = 0;
    draw_entry(0, 8);
    load_staging(0, 27);
    staged_entry.named = 1'b0;
    for (int stage = 0; stage < 16; stage++) begin
      for (int table_sel = 0; table_sel < 3; table_sel++) begin
        for (int op = 1; op <= 2; op++) begin
          logic [1:0] want;
          int         issued_before = issues;
          want = (table_sel != 1 && (stage > 11 || stage >= STAGES)) ? SLVERR : OKAY;
          command(op, table_sel, 7, 0, stage, stage + 8 * table_sel);
          if (last_bresp !== want)
            fail($sformatf("CMD op %0d table %0d stage %0d with %0d stages built answered %0d, expected %0d",
                           op, table_sel, stage, STAGES, last_bresp, want));
          if ((issues != issued_before) != (want == OKAY))
            fail($sformatf("CMD op %0d table %0d stage %0d: %0d slots issued", op, table_sel, stage, issues - issued_before));
          if (want == SLVERR && stage < 12) refused_unbuilt++;
        end
      end
    end
    if (refused_unbuilt != 4 * (12 - STAGES))
      fail($sformatf("%0d commands refused below stage 12, expected %0d", refused_unbuilt, 4 * (12 - STAGES)));
    idle(80);
  endtask

  // PTP SETTINGS
  // The values expected below are written out from the register rules, on
  // top of the model's check of every read and of the settings every cycle.
  task automatic expect_read(logic [15:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    axi_read(addr, data);
    if (data !== want) fail($sformatf("%s read %h, expected %h", what, data, want));
  endtask

  task automatic expect_delay(logic [63:0] want, string what);
    if (dcfg_bus.ptp_delay !== want)
      fail($sformatf("%s: PTP delay to the deparser %h, expected %h", what, dcfg_bus.ptp_delay, want));
  endtask

  task automatic test_ptp_words();
    axi_write(A_PTP_LO, 32'h0);
    axi_write(A_PTP_HI, 32'h0);
    expect_delay(64'h0, "delay written as zero");

    // The low word waits for the high word
    axi_write(A_PTP_LO, 32'h89AB_CDEF);
    idle(2);
    expect_delay(64'h0, "low word staged");
    expect_read(A_PTP_LO, 32'h0, "PTP_DELAY_LO with a word staged");
    expect_read(A_PTP_HI, 32'h0, "PTP_DELAY_HI with a word staged");
    axi_write(A_PTP_HI, 32'h0123_4567);
    idle(2);
    expect_delay(64'h0123_4567_89AB_CDEF, "both words written");
    expect_read(A_PTP_LO, 32'h89AB_CDEF, "PTP_DELAY_LO in use");
    expect_read(A_PTP_HI, 32'h0123_4567, "PTP_DELAY_HI in use");

    // A second high word write takes the same staged low word
    axi_write(A_PTP_HI, 32'hFFFF_FFFF);
    idle(2);
    expect_delay(64'hFFFF_FFFF_89AB_CDEF, "negative delay");

    // Bytes with their strobe low keep the staged word and the high word in use
    axi_write(A_PTP_LO, 32'h1122_3344, 4'b0101);
    axi_write(A_PTP_HI, 32'h5566_7788, 4'b1010);
    idle(2);
    expect_delay(64'h55FF_77FF_8922_CD44, "partial strobes");
    axi_write(A_PTP_LO, 32'h0, 4'b1111);
    axi_write(A_PTP_HI, 32'h0, 4'b0000);
    idle(2);
    expect_delay(64'h55FF_77FF_0000_0000, "high word written with no strobe");

    // Byte time
    axi_write(A_PTP_BT, 32'h0A3D_70A4);
    expect_read(A_PTP_BT, 32'h0A3D_70A4, "PTP_BYTE_TIME");
    axi_write(A_PTP_BT, 32'hFFFF_0000, 4'b0011);
    expect_read(A_PTP_BT, 32'h0A3D_0000, "PTP_BYTE_TIME after a partial write");
    if (dcfg_bus.ptp_byte_time !== 32'h0A3D_0000)
      fail($sformatf("PTP byte time to the deparser %h, expected 0a3d0000", dcfg_bus.ptp_byte_time));
  endtask

  // A write whose address and data are taken in cycle H reaches the
  // deparser in cycle H + 2 and not in cycle H, so a return accepted after
  // H + 2 uses the new value and one accepted before H the old.
  task automatic ptp_take_timing(logic [15:0] addr, logic [31:0] value);
    logic [63:0] delay_before;
    logic [31:0] byte_time_before;
    logic [31:0] ts_delay_before;
    @(negedge clk);
    delay_before     = dcfg_bus.ptp_delay;
    byte_time_before = dcfg_bus.ptp_byte_time;
    ts_delay_before  = dcfg_bus.ts_egress_delay;
    axi.awvalid <= 1'b1;
    axi.awaddr  <= addr;
    axi.wvalid  <= 1'b1;
    axi.wdata   <= value;
    axi.wstrb   <= 4'hF;
    axi.bready  <= 1'b1;
    @(posedge clk);
    if (!(axi.awready && axi.wready)) fail("idle port refused a write");
    if (dcfg_bus.ptp_delay !== delay_before || dcfg_bus.ptp_byte_time !== byte_time_before ||
        dcfg_bus.ts_egress_delay !== ts_delay_before)
      fail("PTP or INT settings changed in the cycle their write was taken");
    @(negedge clk);
    axi.awvalid <= 1'b0;
    axi.wvalid  <= 1'b0;
    @(negedge clk);
    if (addr == A_PTP_HI && dcfg_bus.ptp_delay !== {value, m_ptp_staged})
      fail($sformatf("PTP delay %h two cycles after its write, expected %h", dcfg_bus.ptp_delay,
                     {value, m_ptp_staged}));
    if (addr == A_PTP_BT && dcfg_bus.ptp_byte_time !== value)
      fail($sformatf("PTP byte time %h two cycles after its write, expected %h",
                     dcfg_bus.ptp_byte_time, value));
    if (addr == A_TS_DELAY && dcfg_bus.ts_egress_delay !== value)
      fail($sformatf("TS_EGRESS_DELAY %h two cycles after its write, expected %h",
                     dcfg_bus.ts_egress_delay, value));
    while (!axi.bvalid) @(posedge clk);
    @(negedge clk);
    axi.bready <= 1'b0;
  endtask

  // Counter 16 counts up to four events a cycle and has its own clear bit.
  task automatic test_ptp_missed();
    logic [31:0] parity_count;
    logic [31:0] int_count;
    traffic = 1'b0;
    idle(6);
    axi_write(A_CNT_CLEAR, 32'h0001_0000);
    idle(6);
    expect_read(A_COUNT + 16'h40, 32'd0, "PTP_MISSED after its clear");
    axi_read(A_COUNT + 16'h3C, parity_count);
    axi_read(A_COUNT + 16'h44, int_count);

    @(posedge clk);
    ptp_missed_hold  = 1'b1;
    ptp_missed_level = 3'd4;
    repeat (25) @(posedge clk);
    for (int level = 3; level >= 1; level--) begin
      ptp_missed_level = 3'(level);
      @(posedge clk);
    end
    ptp_missed_hold = 1'b0;
    idle(8);
    expect_read(A_COUNT + 16'h40, 32'd106, "PTP_MISSED after 106 events");
    expect_read(A_COUNT + 16'h3C, parity_count, "TBL_PARITY while only PTP_MISSED counted");
    expect_read(A_COUNT + 16'h44, int_count, "INT_MISSED while only PTP_MISSED counted");

    axi_write(A_CNT_CLEAR, 32'h0000_FFFF);
    idle(6);
    expect_read(A_COUNT + 16'h40, 32'd106, "PTP_MISSED after a clear of counters 0 to 15");
    axi_write(A_CNT_CLEAR, 32'h0001_0000);
    idle(6);
    expect_read(A_COUNT + 16'h40, 32'd0, "PTP_MISSED after CNT_CLEAR bit 16");
  endtask

  // TS_EGRESS_DELAY is a plain 32-bit word with byte strobes, in use two
  // cycles after its write is taken, and reset to zero.
  task automatic test_ts_delay();
    axi_write(A_TS_DELAY, 32'hFFFF_F000);
    expect_read(A_TS_DELAY, 32'hFFFF_F000, "TS_EGRESS_DELAY written negative");
    idle(2);
    if (dcfg_bus.ts_egress_delay !== 32'hFFFF_F000)
      fail($sformatf("TS_EGRESS_DELAY to the deparser %h, expected fffff000", dcfg_bus.ts_egress_delay));
    axi_write(A_TS_DELAY, 32'h1234_5678, 4'b0101);
    expect_read(A_TS_DELAY, 32'hFF34_F078, "TS_EGRESS_DELAY after a write of bytes 0 and 2");
    axi_write(A_TS_DELAY, 32'h0000_0000, 4'b1000);
    expect_read(A_TS_DELAY, 32'h0034_F078, "TS_EGRESS_DELAY after a write of byte 3");
    axi_write(A_TS_DELAY, 32'hFFFF_FFFF, 4'b0000);
    expect_read(A_TS_DELAY, 32'h0034_F078, "TS_EGRESS_DELAY after a write with no strobe");
    axi_write(A_TS_DELAY, 32'h8000_0001, 4'b1001);
    expect_read(A_TS_DELAY, 32'h8034_F001, "TS_EGRESS_DELAY after a write of bytes 0 and 3");
    if (last_rresp !== OKAY) fail("TS_EGRESS_DELAY read did not answer OKAY");
    axi_write(A_TS_DELAY, $urandom);
    if (last_bresp !== OKAY) fail("TS_EGRESS_DELAY write did not answer OKAY");
    expect_read(A_PTP_BT, m_ptp_bt, "PTP_BYTE_TIME after TS_EGRESS_DELAY writes");
    expect_read(A_PTP_HI, m_ptp_delay[63:32], "PTP_DELAY_HI after TS_EGRESS_DELAY writes");
    for (int n = 0; n < 12; n++) begin
      axi_write(A_TS_DELAY, $urandom, 4'($urandom));
      if ($urandom_range(0, 1)) read_check(A_TS_DELAY);
    end
  endtask

  // Counter 17 takes 0 to 4 events a cycle and restarts at the events of
  // the cycle in which CNT_CLEAR bit 17 takes effect.
  task automatic test_int_missed();
    logic [31:0] ptp_count;
    logic [ 1:0] resp;
    traffic = 1'b0;
    idle(6);
    axi_write(A_CNT_CLEAR, 32'h0002_0000);
    idle(6);
    expect_read(A_COUNT + 16'h44, 32'd0, "INT_MISSED after its clear");
    axi_read(A_COUNT + 16'h40, ptp_count);

    @(posedge clk);
    int_missed_hold  = 1'b1;
    int_missed_level = 3'd4;
    repeat (20) @(posedge clk);
    for (int level = 3; level >= 0; level--) begin
      int_missed_level = 3'(level);
      @(posedge clk);
    end
    int_missed_hold = 1'b0;
    idle(8);
    expect_read(A_COUNT + 16'h44, 32'd86, "INT_MISSED after 86 events");
    expect_read(A_COUNT + 16'h40, ptp_count, "PTP_MISSED while only INT_MISSED counted");

    axi_write(A_CNT_CLEAR, 32'h0001_FFFF);
    idle(6);
    expect_read(A_COUNT + 16'h44, 32'd86, "INT_MISSED after a clear of counters 0 to 16");

    // A clear taken while every cycle has events. The write is taken at one
    // edge and takes effect in the next cycle, whose events are the first
    // ones counted.
    for (int level = 1; level <= 4; level++) begin
      int held = $urandom_range(0, 12);
      @(posedge clk);
      int_missed_hold  = 1'b1;
      int_missed_level = 3'(level);
      idle(3);
      @(negedge clk);
      axi.awvalid <= 1'b1;
      axi.awaddr  <= A_CNT_CLEAR;
      axi.wvalid  <= 1'b1;
      axi.wdata   <= 32'h0002_0000;
      axi.wstrb   <= 4'b0100;
      @(posedge clk);
      if (!(axi.awready && axi.wready)) fail("idle port refused a write");
      @(negedge clk);
      axi.awvalid <= 1'b0;
      axi.wvalid  <= 1'b0;
      @(posedge clk);
      repeat (held) @(posedge clk);
      int_missed_hold = 1'b0;
      b_take(resp);
      if (resp !== OKAY) fail("CNT_CLEAR write did not answer OKAY");
      idle(8);
      expect_read(A_COUNT + 16'h44, 32'(level * (held + 1)),
                  $sformatf("INT_MISSED cleared with %0d events a cycle, then %0d more cycles", level, held));
    end

    read_check(A_COUNT + 16'h48);
    if (last_rresp !== SLVERR) fail("the word after the last counter did not answer SLVERR");
    axi_write(A_COUNT + 16'h44, 32'h0);
    if (last_bresp !== SLVERR) fail("a write to INT_MISSED did not answer SLVERR");
    axi_write(A_CNT_CLEAR, 32'h0002_0000);
    idle(6);
    expect_read(A_COUNT + 16'h44, 32'd0, "INT_MISSED after CNT_CLEAR bit 17");
  endtask

  // Reset with a CMD waiting, a read in flight and events running
  task automatic reset_mid_traffic();
    axi_write(A_PTP_LO, 32'hDEAD_BEEF);
    axi_write(A_PTP_HI, 32'h1234_5678);
    axi_write(A_PTP_LO, 32'hCAFE_F00D);
    axi_write(A_PTP_BT, 32'h0000_0001);
    axi_write(A_TS_DELAY, 32'hC0DE_0042);
    grant_pct = 0;
    traffic   = 1'b1;
    draw_entry(0, 3);
    load_staging(0, 4);
    @(negedge clk);
    axi.awvalid <= 1'b1;
    axi.awaddr  <= A_CMD;
    axi.wvalid  <= 1'b1;
    axi.wdata   <= cfg_cmd_word(1, 0, 7, 0, 5 % STAGES, 5, 1);
    axi.wstrb   <= 4'hF;
    axi.bready  <= 1'b0;
    do @(posedge clk); while (!(axi.awready && axi.wready));
    @(negedge clk);
    axi.awvalid <= 1'b0;
    axi.wvalid  <= 1'b0;
    axi.arvalid <= 1'b1;
    axi.araddr  <= A_ID;
    idle(10);
    if (!slot_bus.req) fail("slot not requested before the reset");
    rst_n       <= 1'b0;
    axi.arvalid <= 1'b0;
    traffic     = 1'b0;
    grant_pct   = 100;
    idle(4);
    first_cycle_access($urandom);
    check_reset_values();
    expect_read(A_PTP_BT, PTP_BT_INIT, "PTP_BYTE_TIME after reset");
    expect_read(A_PTP_LO, 32'h0, "PTP_DELAY_LO after reset");
    expect_read(A_TS_DELAY, 32'h0, "TS_EGRESS_DELAY after reset");
    axi_write(A_PTP_HI, 32'h7777_0000);
    idle(2);
    expect_delay(64'h7777_0000_0000_0000, "high word alone after reset");
    commit_after_reset(STAGES - 1, 31);
    draw_entry(0, 16);
    load_staging(0, 27);
    command(1, 0, 7, 0, 0, 0);
  endtask

  // SEQUENCE
  initial begin
    int regs_errors;
    cfg_seed(int'($urandom));
    for (int w = 0; w < STAGE_WORDS; w++) m_stage[w] = 'x;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < 256; w++) dp_mem[b][w] = '0;
      for (int w = 0; w < DP_BANK_WORDS; w++) m_dp[b][w] = '0;
    end
    m_rdbk    = 'x;
    m_rdbk_known = 1'b0;
    m_switches = 0;
    m_forces = 0;
    m_last_change = 0;
    m_enable_change = 0;

    regs_errors = cfg_regs_check();
    if (regs_errors != 0) fail($sformatf("register header disagrees with the specification in %0d places", regs_errors));

    rst_n = 1'b0;
    idle(5);
    phase("reset values");
    first_cycle_access($urandom);
    check_reset_values();
    phase("commit after reset");
    commit_after_reset(4 % STAGES, 9);
    for (int w = 0; w < STAGE_WORDS; w++) axi_write(A_STAGE + 16'(4 * w), $urandom);
    phase("address map");
    test_map(150);
    phase("staging buffer");
    test_staging(60);
    same_cycle(A_STAGE + 16'h0014, $urandom);
    same_cycle(A_IRQ_ENABLE, $urandom);
    phase("events");
    test_events(6);
    irq_timing();
    for (int offset = -1; offset <= 1; offset++) begin
      collide(A_IRQ_STATUS, 32'h7F, offset);
      collide(A_CNT_CLEAR, 32'h3FFFF, offset);
    end
    phase("PTP settings");
    test_ptp_words();
    same_cycle(A_PTP_HI, $urandom);
    same_cycle(A_PTP_LO, $urandom);
    same_cycle(A_PTP_BT, $urandom);
    ptp_take_timing(A_PTP_HI, $urandom);
    ptp_take_timing(A_PTP_BT, $urandom);
    test_ptp_missed();
    phase("INT settings");
    test_ts_delay();
    same_cycle(A_TS_DELAY, $urandom);
    ptp_take_timing(A_TS_DELAY, $urandom);
    test_int_missed();
    phase("deparse banks");
    test_dp(120);
    phase("configuration banks");
    grant_pct = 50;
    test_banks(150);
    grant_pct = 100;
    phase("commands");
    grant_pct = 30;
    test_commits(60);
    phase($sformatf("stage numbers, %0d stages built", STAGES));
    grant_pct = 100;
    test_stage_numbers();
    phase("back-to-back commits");
    test_back_to_back(6);
    phase("readback");
    grant_pct = 50;
    test_readback(4);
    readbacks_in_flight(2);
    readbacks_in_flight(4);
    phase("reset in traffic");
    reset_mid_traffic();
    idle(40);
    quiet_check();

    if (exp_slots.size() != 0) fail($sformatf("%0d good CMDs never issued", exp_slots.size()));
    if (reads_checked < 500 || writes_checked < 500 || issues < 40 || quiet_reads < 10)
      fail($sformatf("too little checked: reads %0d writes %0d slots %0d quiet %0d", reads_checked, writes_checked, issues, quiet_reads));
    if (parity_wide_cycles == 0) fail("no cycle had more than 7 table parity detections");
    if (parity_bank_reads[0] == 0 || parity_bank_reads[1] == 0)
      fail($sformatf("PARITY_INFO read with bank 0 %0d times and bank 1 %0d times", parity_bank_reads[0], parity_bank_reads[1]));
    if (switch_irq_reads == 0) fail("IRQ_STATUS never read with bit 6 set");
    if (old_bank_refusals < 3 || switch_ends < 2 || force_count < 2)
      fail($sformatf("too few bank cases: %0d old bank refusals, %0d switch ends, %0d force-completes",
                     old_bank_refusals, switch_ends, force_count));
    if (irq_changes < 20) fail($sformatf("irq changed only %0d times", irq_changes));
    if (ptp_delay_changes < 8 || ptp_bt_changes < 4 || ptp_partial_writes < 4)
      fail($sformatf("too few PTP writes: %0d delay changes, %0d byte time changes, %0d partial",
                     ptp_delay_changes, ptp_bt_changes, ptp_partial_writes));
    if (ts_delay_changes < 8 || ts_partial_writes < 4)
      fail($sformatf("too few TS_EGRESS_DELAY writes: %0d changes, %0d partial", ts_delay_changes, ts_partial_writes));
    for (int level = 0; level <= 4; level++)
      if (int_missed_seen[level] == 0) fail($sformatf("no cycle had %0d INT_MISSED events", level));
    if (int_clear_meets < 4) fail($sformatf("INT_MISSED cleared in a cycle with events only %0d times", int_clear_meets));
    $display("cfg: %0d reads checked, %0d left unchecked in traffic, %0d writes, %0d slots, closest slots %0d cycles",
             reads_checked, reads_skipped, writes_checked, issues, min_gap);
    $display("cfg: %0d irq changes checked, %0d cycles with more than 7 parity detections", irq_changes,
             parity_wide_cycles);
    $display("cfg: %0d old bank commits refused, %0d switches, %0d force-completes, %0d switch ends",
             old_bank_refusals, switch_count, force_count, switch_ends);
    $display("cfg: %0d PTP delay changes, %0d byte time changes, %0d partial PTP writes",
             ptp_delay_changes, ptp_bt_changes, ptp_partial_writes);
    $display("cfg: %0d TS_EGRESS_DELAY changes, %0d partial, %0d INT_MISSED clears meeting events",
             ts_delay_changes, ts_partial_writes, int_clear_meets);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
