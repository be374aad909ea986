// AXI4-Lite register port of the parser and deparser.
module ppu_cfg
  import ppu_pkg::*;
#(
    parameter int BUILT_STAGES = ppu_pkg::STAGES  // stages in each lane
) (
    input  logic             clk,
    input  logic             rst_n,
           ppu_axil_if.slave axi,
           ppu_slot_if.cfg   slot,
           ppu_rdbk_if.dst   rdbk,
           ppu_dcfg_if.cfg   dcfg,
           ppu_evt_if.cfg    evt,
    output logic             irq
);

  localparam logic [31:0] ID_VALUE = 32'h5050_5531;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam int IRQ_BITS = 7;
  localparam int WORD_SEL_W = $clog2(STAGE_WORDS);
  localparam int COUNTER_SELECT_W = $clog2(COUNTERS);
  localparam int OPEN_W = 3;  // four readbacks in the lanes and one waiting

  // Staging layout, in words
  localparam int SACT_WORD = 3;
  localparam int WACT_WORD = 4;
  localparam int PARITY_WORD = 63;
  localparam int STAGED_W = 32 * WACT_WORD + WACT_BODY_W;

  // ADDRESS DECODE
  typedef enum logic [4:0] {
    REG_ID,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_PARITY_INFO,
    REG_DP_CTRL,
    REG_CNT_CLEAR,
    REG_CMD,
    REG_PTP_DELAY_LO,
    REG_PTP_DELAY_HI,
    REG_PTP_BYTE_TIME,
    REG_TS_EGRESS_DELAY,
    REG_STAGE,
    REG_RDBK,
    REG_COUNT,
    REG_DP,
    REG_NONE
  } reg_e;

  // Word address only. The two low address bits are ignored, as wstrb
  // selects the bytes.
  function automatic reg_e decode(input logic [AXI_ADDR_W-1:2] addr);
    reg_e target;
    target = REG_NONE;
    if (addr[15:6] == 10'h000) begin
      case (addr[5:2])
        4'h0:    target = REG_ID;
        4'h1:    target = REG_STATUS;
        4'h2:    target = REG_IRQ_STATUS;
        4'h3:    target = REG_IRQ_ENABLE;
        4'h4:    target = REG_PARITY_INFO;
        4'h5:    target = REG_DP_CTRL;
        4'h6:    target = REG_CNT_CLEAR;
        4'h8:    target = REG_CMD;
        4'hC:    target = REG_PTP_DELAY_LO;
        4'hD:    target = REG_PTP_DELAY_HI;
        4'hE:    target = REG_PTP_BYTE_TIME;
        4'hF:    target = REG_TS_EGRESS_DELAY;
        default: target = REG_NONE;
      endcase
    end else if (addr[15:8] == 8'h01) begin
      target = REG_STAGE;
    end else if (addr[15:8] == 8'h02) begin
      target = REG_RDBK;
    end else if (addr[15:7] == 9'h008 && addr[6:2] < 5'(COUNTERS)) begin
      target = REG_COUNT;
    end else if (addr[15:12] == 4'h1 && !addr[10] && addr[9:2] < DP_ADDR_W'(DP_BANK_WORDS)) begin
      target = REG_DP;
    end
    return target;
  endfunction

  // REGISTER STATE
  logic [STAGE_WORDS-1:0][31:0] stage_q;
  logic [STAGE_WORDS-1:0][31:0] rdbk_q;
  logic                         rdbk_valid_q;
  logic                         rdbk_arrived_q;
  logic [   IRQ_BITS-1:0]       irq_enable_q;
  logic [   IRQ_BITS-1:0]       irq_status;
  logic [           31:0]       parity_info;
  logic [   COUNTERS-1:0][31:0] counters;
  logic [           31:0]       ptp_staged_q;  // PTP_DELAY_LO until PTP_DELAY_HI is written
  logic [       TS_W-1:0]       ptp_delay_q;
  logic [   PTP_BT_W-1:0]       ptp_byte_time_q;
  logic [ TS_DELAY_W-1:0]       ts_delay_q;

  // WRITE ADDRESS AND DATA
  typedef enum logic [2:0] {
    W_IDLE,
    W_RMW_READ,
    W_RMW_WRITE,
    W_CMD,
    W_RESP
  } wr_state_e;

  wr_state_e                  wr_state_q;
  logic                       aw_full_q;
  logic                       w_full_q;
  logic      [AXI_ADDR_W-1:2] aw_addr_q;
  logic      [          31:0] w_data_q;
  logic      [           3:0] w_strb_q;
  logic      [           1:0] bresp_q;
  logic                       aw_take;
  logic                       w_take;
  logic                       b_done;

  assign axi.awready = rst_n & ~aw_full_q;
  assign axi.wready  = rst_n & ~w_full_q;
  assign aw_take     = axi.awvalid & axi.awready;
  assign w_take      = axi.wvalid & axi.wready;
  assign axi.bvalid  = rst_n & (wr_state_q == W_RESP);
  assign axi.bresp   = bresp_q;
  assign b_done      = axi.bvalid & axi.bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
      end else if (b_done) begin
        aw_full_q <= 1'b0;
      end
      if (w_take) begin
        w_full_q <= 1'b1;
      end else if (b_done) begin
        w_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= axi.awaddr[AXI_ADDR_W-1:2];
    end
    if (w_take) begin
      w_data_q <= axi.wdata;
      w_strb_q <= axi.wstrb;
    end
  end

  // WRITE DECODE
  reg_e                  wr_target;
  logic                  wr_exec;
  logic [          31:0] byte_mask;
  logic [          31:0] cmd_data;
  logic [WORD_SEL_W-1:0] wr_word;
  logic                  wr_bank;
  logic                  bank_refused;

  assign wr_target    = decode(aw_addr_q);
  assign wr_exec      = (wr_state_q == W_IDLE) & aw_full_q & w_full_q;
  assign byte_mask    = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};
  assign cmd_data     = w_data_q & byte_mask;
  assign wr_word      = aw_addr_q[2+:WORD_SEL_W];
  assign wr_bank      = aw_addr_q[11];
  assign bank_refused = dcfg.pending | (wr_bank == dcfg.active);

  // COMMAND AND SLOT ISSUE
  logic                cmd_start;
  logic                cmd_done;
  logic [         1:0] cmd_resp;
  logic                readback_started;
  logic [STAGED_W-1:0] staged;

  assign cmd_start = wr_exec & (wr_target == REG_CMD);
  assign staged    = STAGED_W'(stage_q);

  ppu_cfg_cmd #(
      .BUILT_STAGES(BUILT_STAGES),
      .STAGED_W(STAGED_W)
  ) u_cmd (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (cmd_start),
      .op              (cmd_data[1:0]),
      .tbl             (cmd_data[3:2]),
      .parts           (cmd_data[6:4]),
      .bad_par         (cmd_data[7]),
      .stage           (cmd_data[8+:STAGE_W]),
      .index           (cmd_data[16+:IDX_W]),
      .bank            (cmd_data[12]),
      .staging         (staged),
      .active_bank     (dcfg.active),
      .switch_pending  (dcfg.pending),
      .done            (cmd_done),
      .resp            (cmd_resp),
      .readback_started(readback_started),
      .slot            (slot)
  );

  // WRITE SEQUENCE
  logic       rmw_read;
  logic       rmw_write;
  logic       dp_write_now;
  logic       ctrl_write;
  logic       ctrl_refused;
  logic       switch_now;
  logic       force_now;
  logic       rd_dp_re;
  logic [1:0] exec_resp;

  assign dp_write_now = wr_exec & (wr_target == REG_DP) & ~bank_refused & (&w_strb_q);
  assign rmw_read     = (wr_state_q == W_RMW_READ) & ~rd_dp_re;
  assign rmw_write    = (wr_state_q == W_RMW_WRITE);

  // DP_CTRL refusals: both bits at once, a switch while one is pending, and
  // a force-complete with none pending
  assign ctrl_write   = wr_exec & (wr_target == REG_DP_CTRL);
  assign ctrl_refused = cmd_data[0] ? (cmd_data[1] | dcfg.pending) : (cmd_data[1] & ~dcfg.pending);
  assign switch_now   = ctrl_write & cmd_data[0] & ~ctrl_refused;
  assign force_now    = ctrl_write & cmd_data[1] & ~ctrl_refused;

  always_comb begin
    case (wr_target)
      REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CNT_CLEAR, REG_STAGE: exec_resp = RESP_OKAY;
      REG_PTP_DELAY_LO, REG_PTP_DELAY_HI, REG_PTP_BYTE_TIME: exec_resp = RESP_OKAY;
      REG_TS_EGRESS_DELAY: exec_resp = RESP_OKAY;
      REG_DP_CTRL: exec_resp = ctrl_refused ? RESP_SLVERR : RESP_OKAY;
      REG_DP: exec_resp = bank_refused ? RESP_SLVERR : RESP_OKAY;
      default: exec_resp = RESP_SLVERR;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state_q <= W_IDLE;
      bresp_q    <= RESP_OKAY;
    end else begin
      case (wr_state_q)
        W_IDLE: begin
          if (wr_exec) begin
            bresp_q <= exec_resp;
            if (wr_target == REG_CMD) begin
              wr_state_q <= W_CMD;
            end else if (wr_target == REG_DP && !bank_refused && !(&w_strb_q) && |w_strb_q) begin
              wr_state_q <= W_RMW_READ;
            end else begin
              wr_state_q <= W_RESP;
            end
          end
        end
        W_RMW_READ: begin
          if (rmw_read) begin
            wr_state_q <= W_RMW_WRITE;
          end
        end
        W_RMW_WRITE: begin
          wr_state_q <= W_RESP;
        end
        W_CMD: begin
          if (cmd_done) begin
            bresp_q    <= cmd_resp;
            wr_state_q <= W_RESP;
          end
        end
        W_RESP: begin
          if (b_done) begin
            wr_state_q <= W_IDLE;
          end
        end
        default: begin
          wr_state_q <= W_IDLE;
        end
      endcase
    end
  end

  // STORAGE REGISTERS
  // The staging buffer is reset, so a commit of words never written carries
  // zeros with good parity and gets a known response.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (wr_exec && wr_target == REG_STAGE) begin
      stage_q[wr_word] <= (stage_q[wr_word] & ~byte_mask) | cmd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_exec && wr_target == REG_IRQ_ENABLE) begin
      irq_enable_q <= (irq_enable_q & ~byte_mask[IRQ_BITS-1:0]) | cmd_data[IRQ_BITS-1:0];
    end
  end

  // PTP CORRECTION SETTINGS
  // The low word of PTP_DELAY waits in ptp_staged_q, and the write of the
  // high word takes both into use at once, so the deparser never sees half
  // of a new delay.
  assign dcfg.ptp_delay     = ptp_delay_q;
  assign dcfg.ptp_byte_time = ptp_byte_time_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptp_staged_q <= '0;
    end else if (wr_exec && wr_target == REG_PTP_DELAY_LO) begin
      ptp_staged_q <= (ptp_staged_q & ~byte_mask) | cmd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptp_delay_q <= '0;
    end else if (wr_exec && wr_target == REG_PTP_DELAY_HI) begin
      ptp_delay_q <= {(ptp_delay_q[63:32] & ~byte_mask) | cmd_data, ptp_staged_q};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptp_byte_time_q <= PTP_BT_RESET;
    end else if (wr_exec && wr_target == REG_PTP_BYTE_TIME) begin
      ptp_byte_time_q <= (ptp_byte_time_q & ~byte_mask) | cmd_data;
    end
  end

  // INT EGRESS TIMESTAMP DELAY
  assign dcfg.ts_egress_delay = ts_delay_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ts_delay_q <= '0;
    end else if (wr_exec && wr_target == REG_TS_EGRESS_DELAY) begin
      ts_delay_q <= (ts_delay_q & ~byte_mask) | cmd_data;
    end
  end

  // DEPARSE PROGRAM PORT
  // A write with some strobes low reads the old word first and merges it,
  // because the bank store takes whole words only.
  assign dcfg.we         = rst_n & (dp_write_now | rmw_write);
  assign dcfg.wbank      = wr_bank;
  assign dcfg.waddr      = aw_addr_q[2+:DP_ADDR_W];
  assign dcfg.wdata      = rmw_write ? ((dcfg.rdata & ~byte_mask) | cmd_data) : w_data_q;
  assign dcfg.re         = rst_n & (rd_dp_re | rmw_read);
  assign dcfg.switch_req = rst_n & switch_now;
  assign dcfg.force_req  = rst_n & force_now;

  // READ PIPELINE
  logic                  ar_take;
  logic                  rd_busy_q;
  logic                  rd_look_q;
  logic                  rd_mux_q;
  logic                  rvalid_q;
  logic [AXI_ADDR_W-1:2] rd_addr_q;
  reg_e                  rd_target;
  logic [          31:0] rd_word;
  logic [          31:0] rd_local_q;
  logic                  rd_is_dp_q;
  logic                  rd_err_q;
  logic [          31:0] rdata_q;
  logic [           1:0] rresp_q;

  assign axi.arready = rst_n & ~rd_busy_q;
  assign ar_take     = axi.arvalid & axi.arready;
  assign axi.rvalid  = rst_n & rvalid_q;
  assign axi.rdata   = rdata_q;
  assign axi.rresp   = rresp_q;
  assign rd_target   = decode(rd_addr_q);
  assign rd_dp_re    = rd_look_q & (rd_target == REG_DP);

  assign dcfg.rbank  = rd_dp_re ? rd_addr_q[11] : wr_bank;
  assign dcfg.raddr  = rd_dp_re ? rd_addr_q[2+:DP_ADDR_W] : aw_addr_q[2+:DP_ADDR_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
      rd_look_q <= 1'b0;
      rd_mux_q  <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      rd_look_q <= ar_take;
      rd_mux_q  <= rd_look_q;
      if (ar_take) begin
        rd_busy_q <= 1'b1;
      end else if (axi.rvalid && axi.rready) begin
        rd_busy_q <= 1'b0;
      end
      if (rd_mux_q) begin
        rvalid_q <= 1'b1;
      end else if (axi.rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      rd_addr_q <= axi.araddr[AXI_ADDR_W-1:2];
    end
  end

  // COUNTER SELECT
  // A 5-bit index also names words past the last counter, so the select is
  // built for the counters alone.
  logic [31:0] count_word;

  always_comb begin
    count_word = '0;
    for (int c = 0; c < COUNTERS; c++) begin
      if (rd_addr_q[2+:COUNTER_SELECT_W] == COUNTER_SELECT_W'(c)) count_word = counters[c];
    end
  end

  // Registers sampled in the cycle after the address, before a write
  // accepted in the same cycle as the read has taken effect
  always_comb begin
    case (rd_target)
      REG_ID: rd_word = ID_VALUE;
      REG_STATUS:
      rd_word = {27'd0, dcfg.loaded[1], dcfg.loaded[0], dcfg.pending, dcfg.active, rdbk_valid_q};
      REG_IRQ_STATUS: rd_word = {{(32 - IRQ_BITS) {1'b0}}, irq_status};
      REG_IRQ_ENABLE: rd_word = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_q};
      REG_PARITY_INFO: rd_word = parity_info;
      REG_STAGE: rd_word = stage_q[rd_addr_q[2+:WORD_SEL_W]];
      REG_RDBK: rd_word = rdbk_q[rd_addr_q[2+:WORD_SEL_W]];
      REG_PTP_DELAY_LO: rd_word = ptp_delay_q[31:0];
      REG_PTP_DELAY_HI: rd_word = ptp_delay_q[63:32];
      REG_PTP_BYTE_TIME: rd_word = ptp_byte_time_q;
      REG_TS_EGRESS_DELAY: rd_word = ts_delay_q;
      REG_COUNT: rd_word = count_word;
      default: rd_word = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rd_look_q) begin
      rd_local_q <= rd_word;
      rd_is_dp_q <= (rd_target == REG_DP);
      rd_err_q   <= (rd_target == REG_NONE);
    end
    if (rd_mux_q) begin
      rdata_q <= rd_is_dp_q ? dcfg.rdata : rd_local_q;
    end
  end

  // The response is reset because it is a control output, even while rvalid is low
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rresp_q <= RESP_OKAY;
    end else if (rd_mux_q) begin
      rresp_q <= rd_err_q ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // READBACK BUFFER
  logic [STAGE_WORDS*32-1:0] rdbk_image;

  always_comb begin
    rdbk_image = '0;
    case (rdbk.slot.tbl)
      TBL_ENTRY: begin
        rdbk_image[0+:TCAM_BODY_W] = rdbk.slot.tcam.word;
        rdbk_image[32*SACT_WORD+:SACT_BODY_W] = rdbk.slot.sact.body;
        rdbk_image[32*WACT_WORD+:WACT_BODY_W] = rdbk.slot.wact.body;
        rdbk_image[32*PARITY_WORD+:3] = {
          rdbk.slot.wact.parity, rdbk.slot.sact.parity, rdbk.slot.tcam.parity
        };
      end
      TBL_START: begin
        rdbk_image[0+:$bits(start_t)] = rdbk.slot.start;
      end
      TBL_LIMITS: begin
        rdbk_image[0+:$bits(limits_t)] = rdbk.slot.limits;
      end
      default: begin
        rdbk_image = '0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (rdbk.valid) begin
      rdbk_q <= rdbk_image;
    end
  end

  // READBACKS IN FLIGHT
  // Readbacks return in order, so the one that empties the count belongs to
  // the latest command. Older returns refill the buffer but set no status.
  logic [OPEN_W-1:0] rdbk_open_q;
  logic [OPEN_W-1:0] rdbk_open_next;
  logic              rdbk_last;

  always_comb begin
    rdbk_open_next = rdbk_open_q;
    if (readback_started) begin
      rdbk_open_next = rdbk_open_next + 1'b1;
    end
    if (rdbk.valid) begin
      rdbk_open_next = rdbk_open_next - 1'b1;
    end
  end

  assign rdbk_last = rdbk.valid & (rdbk_open_next == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdbk_open_q <= '0;
    end else begin
      rdbk_open_q <= rdbk_open_next;
    end
  end

  // The valid flag follows the data by a cycle, in step with IRQ_STATUS. A
  // new command clears it even when the previous one has just landed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdbk_arrived_q <= 1'b0;
      rdbk_valid_q   <= 1'b0;
    end else begin
      rdbk_arrived_q <= rdbk_last;
      if (readback_started) begin
        rdbk_valid_q <= 1'b0;
      end else if (rdbk_arrived_q) begin
        rdbk_valid_q <= 1'b1;
      end
    end
  end

  // COUNTERS, INTERRUPTS AND PARITY REPORT
  logic [COUNTERS-1:0] cnt_clear;
  logic [IRQ_BITS-1:0] irq_clear;

  assign cnt_clear = (wr_exec && wr_target == REG_CNT_CLEAR) ? cmd_data[COUNTERS-1:0] : '0;
  assign irq_clear = (wr_exec && wr_target == REG_IRQ_STATUS) ? cmd_data[IRQ_BITS-1:0] : '0;

  ppu_cfg_evt #(
      .IRQ_BITS(IRQ_BITS)
  ) u_evt (
      .clk        (clk),
      .rst_n      (rst_n),
      .evt        (evt),
      .rdbk_done  (rdbk_last),
      .switch_done(dcfg.switch_done),
      .cnt_clear  (cnt_clear),
      .irq_clear  (irq_clear),
      .irq_enable (irq_enable_q),
      .counters   (counters),
      .irq_status (irq_status),
      .parity_info(parity_info),
      .irq        (irq)
  );

endmodule
