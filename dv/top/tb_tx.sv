module tb_tx
  import ppu_pkg::*;
  import tb_dpi_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  longint                    cycle,
  input  logic [TS_W-1:0]           ts,

  input  logic [SEGS-1:0]           tx_valid,
  input  logic [SEGS-1:0]           tx_sop,
  input  logic [SEGS-1:0]           tx_eop,
  input  logic [SEGS*SEG_CNT_W-1:0] tx_bytes,
  input  logic [SEGS-1:0]           tx_err,
  input  logic [SEGS*PORT_W-1:0]    tx_port,
  input  logic [BUS_W-1:0]          tx_data,
  output logic                      tx_ready
);

  localparam int WIRE_RATE  = 150;
  localparam int WIRE_EXTRA = 24;
  localparam int CREDIT_CAP = 4 * 84;

  // READY MODES
  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_PACED  = 2;
  localparam int READY_HOLD   = 3;    // held low until released

  int     ready_mode    = READY_ALWAYS;
  longint ready_at      = -1;           // in hold mode, the one cycle a beat may be taken
  int     stall_percent = 30;
  int     balance;
  bit     packet_open;
  int     packets;
  int     failures;
  longint first_beat;
  longint last_beat;
  longint wire_bytes;
  longint ready_cycles;
  longint busy_cycles;
  bit     held;
  logic [SEGS-1:0]           held_valid;
  logic [SEGS-1:0]           held_sop;
  logic [SEGS-1:0]           held_eop;
  logic [SEGS*SEG_CNT_W-1:0] held_bytes;
  logic [SEGS*PORT_W-1:0]    held_port;
  logic [BUS_W-1:0]          held_data;
  int                        ts_lag_cycles;
  logic [TS_W-1:0]           ts_past[$];   // newest first, one entry a cycle of the lag
  logic [TS_W-1:0]           ts_lag;

  always @(posedge clk) begin
    bit taken;
    int count;
    int debit;
    int owed;
    int ahead;

    ts_lag = ts_past[ts_lag_cycles - 1];
    ts_past.push_front(ts);
    void'(ts_past.pop_back());

    if (!rst_n) begin
      tb_ptp_reset(cycle);
      tx_ready    <= 1'b0;
      balance     = 0;
      packet_open = 1'b0;
      held        = 1'b0;
    end else begin
      owed = tb_egress_state(cycle);
      if (|tx_valid) begin
        count = 0;
        while (count < SEGS && tx_valid[count]) count++;
        if (tx_valid !== SEGS'((1 << count) - 1)) fail($sformatf("tx_valid %b is not segments 0 to n-1 at cycle %0d", tx_valid, cycle));
        if (held && (tx_valid !== held_valid || tx_sop !== held_sop || tx_eop !== held_eop ||
                     tx_bytes !== held_bytes || tx_port !== held_port))
          fail($sformatf("tx beat changed while not taken at cycle %0d", cycle));
        if (tb_tx_present(int'(tx_valid), int'(tx_sop), int'(tx_eop), tx_bytes, tx_data, held, ts_lag, cycle) != 0)
          failures++;
      end
      taken = (|tx_valid) && tx_ready;
      if (tx_ready) ready_cycles++;
      if (|tx_valid) busy_cycles++;

      // BEAT TAKEN
      debit = 0;
      ahead = 0;
      if (taken) begin
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
        for (int s = 0; s < SEGS; s++) begin
          int bytes;
          if (!tx_valid[s]) break;
          bytes = tx_eop[s] ? int'(tx_bytes[s*SEG_CNT_W +: SEG_CNT_W]) : SEG_BYTES;
          if (tx_sop[s]) begin
            if (packet_open) fail($sformatf("tx SOP inside an open packet at cycle %0d", cycle));
            packet_open = 1'b1;
            debit += WIRE_EXTRA;
          end else if (!packet_open) begin
            fail($sformatf("tx segment outside a packet at cycle %0d", cycle));
          end
          if (tx_eop[s]) begin
            if (bytes < 1 || bytes > SEG_BYTES) fail($sformatf("tx_bytes %0d at cycle %0d", bytes, cycle));
            packet_open = 1'b0;
            packets++;
          end
          debit += bytes;
          if (tb_tx_seg(tx_sop[s], tx_eop[s], bytes, tx_err[s], int'(tx_port[s*PORT_W +: PORT_W]),
                        tx_data[s*SEG_W +: SEG_W], cycle, ts_lag, ahead, s) != 0) begin
            failures++;
            fail($sformatf("egress packet differs from the model at cycle %0d", cycle));
          end
          ahead += bytes + (tx_eop[s] ? WIRE_EXTRA : 0);
        end
        wire_bytes += debit;
      end
      held       = (|tx_valid) && !tx_ready;
      held_valid = tx_valid;
      held_sop   = tx_sop;
      held_eop   = tx_eop;
      held_bytes = tx_bytes;
      held_port  = tx_port;
      held_data  = tx_data;

      tb_egress_account(owed, tx_ready, debit);

      // READY
      balance = balance + WIRE_RATE - debit;
      if (balance > CREDIT_CAP) balance = CREDIT_CAP;
      case (ready_mode)
        READY_ALWAYS: tx_ready <= 1'b1;
        READY_RANDOM: tx_ready <= $urandom_range(99) >= stall_percent;
        READY_PACED:  tx_ready <= balance >= 0;
        default:      tx_ready <= ready_at == cycle + 1;
      endcase
    end
  end

  initial begin
    balance      = 0;
    packet_open  = 1'b0;
    packets      = 0;
    failures     = 0;
    first_beat   = -1;
    last_beat    = -1;
    wire_bytes   = 0;
    ready_cycles = 0;
    busy_cycles  = 0;
    held         = 1'b0;
    ts_lag_cycles = tb_ptp_lag();
    if (ts_lag_cycles < 1) $fatal(1, "PTP lag of %0d cycles from the model", ts_lag_cycles);
    ts_past = {};
    repeat (ts_lag_cycles) ts_past.push_back('x);
  end

  function automatic void restart_measure();
    first_beat = -1;
    last_beat  = -1;
    wire_bytes = 0;
  endfunction

  // Wire bytes sent against 150 a cycle between the first and last beat
  function automatic real utilisation();
    if (first_beat < 0 || last_beat <= first_beat) return 0.0;
    return real'(wire_bytes) / (real'(WIRE_RATE) * real'(last_beat - first_beat + 1));
  endfunction

endmodule
