// Event counters, interrupt status and the table parity report.
module ppu_cfg_evt
  import ppu_pkg::*;
#(
    parameter int IRQ_BITS = 7
) (
    input  logic                               clk,
    input  logic                               rst_n,
           ppu_evt_if.cfg                      evt,
    input  logic                               rdbk_done,
    input  logic                               switch_done,
    input  logic          [COUNTERS-1:0]       cnt_clear,
    input  logic          [IRQ_BITS-1:0]       irq_clear,
    input  logic          [IRQ_BITS-1:0]       irq_enable,
    output logic          [COUNTERS-1:0][31:0] counters,
    output logic          [IRQ_BITS-1:0]       irq_status,
    output logic          [        31:0]       parity_info,
    output logic                               irq
);

  localparam int IRQ_TBL_PARITY = 0;
  localparam int IRQ_MAU_MISMATCH = 1;
  localparam int IRQ_DP_ERR = 2;
  localparam int IRQ_BUS_FAULT = 3;
  localparam int IRQ_HQ_OVERFLOW = 4;
  localparam int IRQ_RDBK_DONE = 5;
  localparam int IRQ_SWITCH_DONE = 6;
  localparam int INC_W = evt.TABLE_PARITY_W;  // widest increment

  // INPUT REGISTERS
  // Events arrive from across the block and are registered first. Clears
  // are delayed by the same cycle, so an event and a clear written in one
  // cycle still meet in one cycle.
  logic       [COUNTERS-1:0][INC_W-1:0] inc_q;
  logic       [COUNTERS-1:0]            cnt_clear_q;
  logic       [IRQ_BITS-1:0]            irq_event_q;
  logic       [IRQ_BITS-1:0]            irq_clear_q;
  logic                                 par_seen_q;
  logic       [ STAGE_W-1:0]            par_stage_q;
  par_table_e                           par_table_q;
  logic       [   IDX_W-1:0]            par_index_q;
  logic                                 par_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_q       <= '0;
      cnt_clear_q <= '0;
      irq_event_q <= '0;
      irq_clear_q <= '0;
      par_seen_q  <= 1'b0;
    end else begin
      inc_q[CNT_PKTS_IN]       <= INC_W'(evt.pkts_in);
      inc_q[CNT_PHVS_OUT]      <= INC_W'(evt.phvs_out);
      inc_q[CNT_PKTS_OUT]      <= INC_W'(evt.pkts_out);
      inc_q[CNT_HQ_OVERFLOW]   <= INC_W'(evt.hq_overflow);
      inc_q[CNT_BUS_IDLE_DATA] <= INC_W'(evt.bus_idle_data);
      inc_q[CNT_BUS_SOP_OPEN]  <= INC_W'(evt.bus_sop_open);
      inc_q[CNT_BUS_EOP_IDLE]  <= INC_W'(evt.bus_eop_idle);
      for (int c = 0; c < ERR_CLASSES; c++) begin
        inc_q[int'(CNT_ERR_NO_MATCH)+c] <= INC_W'(evt.err_class[c]);
      end
      inc_q[CNT_DP_ERR]             <= INC_W'(evt.dp_err);
      inc_q[CNT_MAU_MISMATCH]       <= INC_W'(evt.mau_mismatch);
      inc_q[CNT_DROPS]              <= INC_W'(evt.drops);
      inc_q[CNT_TBL_PARITY]         <= evt.tbl_parity;
      inc_q[CNT_PTP_MISSED]         <= INC_W'(evt.ptp_missed);
      inc_q[CNT_INT_MISSED]         <= INC_W'(evt.int_missed);
      cnt_clear_q                   <= cnt_clear;

      irq_event_q[IRQ_TBL_PARITY]   <= |evt.tbl_parity;
      irq_event_q[IRQ_MAU_MISMATCH] <= |evt.mau_mismatch;
      irq_event_q[IRQ_DP_ERR]       <= |evt.dp_err;
      irq_event_q[IRQ_BUS_FAULT]    <= |{evt.bus_idle_data, evt.bus_sop_open, evt.bus_eop_idle};
      irq_event_q[IRQ_HQ_OVERFLOW]  <= |evt.hq_overflow;
      irq_event_q[IRQ_RDBK_DONE]    <= rdbk_done;
      irq_event_q[IRQ_SWITCH_DONE]  <= switch_done;
      irq_clear_q                   <= irq_clear;
      par_seen_q                    <= |evt.tbl_parity;
    end
  end

  always_ff @(posedge clk) begin
    par_stage_q <= evt.par_stage;
    par_table_q <= evt.par_table;
    par_index_q <= evt.par_index;
    par_bank_q  <= evt.par_bank;
  end

  // COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (cnt_clear_q[c]) begin
          counters[c] <= 32'(inc_q[c]);
        end else begin
          counters[c] <= counters[c] + 32'(inc_q[c]);
        end
      end
    end
  end

  // INTERRUPTS
  logic irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_q      <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear_q) | irq_event_q;
      irq_q      <= |(irq_status & irq_enable);
    end
  end

  assign irq = rst_n & irq_q;

  // PARITY REPORT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_info <= '0;
    end else if (par_seen_q) begin
      parity_info <= {1'b1, 14'd0, par_bank_q, 3'd0, par_index_q, 2'd0, par_table_q, par_stage_q};
    end
  end

endmodule
