  // MULTICAST COMMANDS, MARKS AND PAIRING
  // The monitor below keeps its own copy of the deparser's last read command
  // and of the pairing rule, fed only from the block's ports and the lane
  // entries. It predicts every read command, release, mark and pairing
  // outcome, and the counters follow from those.
  localparam int MC_HALF          = 1 << (ID_W - 1);
  localparam int MC_ENTRY_DELAY   = 3;      // request cycle to the first window of the new bank
  localparam int MC_FORCE_DELAY   = 64;     // request cycle to the earliest force
  localparam int MC_RELEASE_BOUND = 8;      // force taking effect to its release
  localparam int MC_COUNT_BOUND   = 64;     // event to counter
  localparam int MC_LANE_HISTORY  = 256;    // cycles of lane entries kept for the switch ID
  localparam int MC_REPORT_LIMIT  = 20;
  localparam int MC_CNT_PKTS_OUT  = 2;
  localparam int MC_CNT_DP_ERR    = 12;
  localparam int MC_CNT_MISMATCH  = 13;
  localparam int MC_CNT_DROPS     = 14;
  localparam int MC_IRQ_MISMATCH  = 1;
  localparam int MC_IRQ_END       = 6;
  localparam int MC_OP_READ       = 0;
  localparam int MC_OP_RELEASE    = 1;

  typedef struct {
    bit [ID_W-1:0]     id;
    bit [COPIES_W-1:0] copies;
  } mc_read_t;

  typedef struct {
    bit [ID_W-1:0] id;
    bit            marked;
    bit            drop;
    longint        cycle;
  } mc_record_t;

  typedef struct {
    bit [ID_W-1:0] id;
    bit            last;
    longint        cycle;
  } mc_offer_t;

  typedef struct {
    longint        cycle;
    bit [ID_W-1:0] id;
    bit            bank;
  } mc_entry_t;

  typedef struct {
    longint        cycle;
    bit [ID_W-1:0] id;
    bit            ready_before;
    bit            checked;
  } mc_release_t;

  bit            mc_watch;
  bit            mc_reset_seen;
  bit            mc_first_after_reset;
  bit            mc_ready_before;

  // last read command, as the deparser must keep it
  bit            mc_have_last;
  bit [ID_W-1:0] mc_last_id;
  int            mc_last_count;
  int            mc_last_taken;

  mc_read_t      mc_due[$];                // read commands owed in this cycle
  mc_record_t    mc_records[$];            // accepted returns not yet taken by pairing
  mc_offer_t     mc_offers[$];             // buffer offers not yet taken by pairing
  mc_entry_t     mc_history[$];            // recent lane entries
  mc_entry_t     mc_trimmed;               // the latest entry dropped from the history
  bit            mc_have_trimmed;
  bit            mc_lane_banks[$];         // bank of every lane entry whose packet has not finished
  int            mc_accepted_of[int];      // accepted returns by ID

  // switch and force
  longint        mc_request;               // request cycle of the latest switch, -1 for none
  bit            mc_request_open;          // its switch ID is not yet known
  bit            mc_switch_have_id;
  bit [ID_W-1:0] mc_switch_id;
  bit            mc_old_bank;
  longint        mc_force_effect;          // cycle the latest force takes effect, -1 for none
  bit            mc_force_checked;
  mc_release_t   mc_releases[$];
  bit [15:0]     mc_aw_addr;
  bit [31:0]     mc_w_data;
  longint        mc_aw_cycle;
  longint        mc_w_cycle;

  // tallies since the last reset
  int            mc_accepted;
  int            mc_marked;
  int            mc_reads_sent;
  int            mc_paired;
  int            mc_paired_drops;
  int            mc_offer_discards;
  int            mc_record_discards;
  int            mc_force_discards;
  int            mc_finished;
  int            mc_sent;                  // egress SOPs taken
  int            mc_faults;
  int            mc_extra_last;            // offers marked last on a packet the walk had not reached

  function automatic void mc_fail(input string text);
    mc_faults++;
    if (mc_faults <= MC_REPORT_LIMIT) fail(text);
    else failures++;
  endfunction

  function automatic int mc_distance(input bit [ID_W-1:0] later, input bit [ID_W-1:0] earlier);
    bit [ID_W-1:0] d;
    d = later - earlier;
    return int'(d);
  endfunction

  function automatic void mc_monitor_reset();
    mc_have_last     = 1'b0;
    mc_last_id       = '0;
    mc_last_count    = 0;
    mc_last_taken    = 0;
    mc_due.delete();
    mc_records.delete();
    mc_offers.delete();
    mc_history.delete();
    mc_have_trimmed  = 1'b0;
    mc_lane_banks.delete();
    mc_accepted_of.delete();
    mc_request       = -1;
    mc_request_open  = 1'b0;
    mc_switch_have_id = 1'b0;
    mc_switch_id     = '0;
    mc_old_bank      = 1'b0;
    mc_force_effect  = -1;
    mc_force_checked = 1'b1;
    mc_releases.delete();
    mc_aw_addr       = '0;
    mc_w_data        = '0;
    mc_aw_cycle      = -1;
    mc_w_cycle       = -1;
    mc_accepted        = 0;
    mc_marked          = 0;
    mc_reads_sent      = 0;
    mc_paired          = 0;
    mc_paired_drops    = 0;
    mc_offer_discards  = 0;
    mc_record_discards = 0;
    mc_force_discards  = 0;
    mc_finished        = 0;
    mc_sent            = 0;
    mc_extra_last      = 0;
  endfunction

  // READ COMMANDS AND MARKS
  // A return names a new read command, joins the group of the last one or
  // is marked, in slot order.
  function automatic void mc_accept(input phv_meta_t meta);
    mc_record_t record;
    mc_read_t   read;
    int         d;
    record.id     = meta.id;
    record.drop   = meta.drop;
    record.cycle  = cycle;
    record.marked = 1'b0;
    d = mc_distance(meta.id, mc_last_id);
    if (!mc_have_last || (d >= 1 && d < MC_HALF)) begin
      read.id     = meta.id;
      read.copies = meta.copies;
      mc_due.push_back(read);
      mc_have_last  = 1'b1;
      mc_last_id    = meta.id;
      mc_last_count = int'(meta.copies) + 1;
      mc_last_taken = 1;
    end else if (d == 0 && mc_last_taken < mc_last_count) begin
      mc_last_taken++;
    end else begin
      record.marked = 1'b1;
      mc_marked++;
    end
    mc_records.push_back(record);
    mc_accepted++;
    if (mc_accepted_of.exists(int'(meta.id))) mc_accepted_of[int'(meta.id)]++;
    else mc_accepted_of[int'(meta.id)] = 1;
  endfunction

  // A release moves the last command forward when it names a newer ID
  function automatic void mc_release_state(input bit [ID_W-1:0] id);
    int d;
    d = mc_distance(id, mc_last_id);
    if (!mc_have_last || (d >= 1 && d < MC_HALF)) begin
      mc_have_last  = 1'b1;
      mc_last_id    = id;
      mc_last_count = 0;
      mc_last_taken = 0;
    end
  endfunction

  // PAIRING
  // Every offer is taken in order against the records. A packet finishes at
  // its last offer, and the n-th packet to finish has the bank of the n-th
  // lane entry.
  function automatic void mc_take_offer(input mc_offer_t offer);
    if (!offer.last) return;
    mc_finished++;
    if (mc_lane_banks.size() == 0) mc_fail($sformatf("last offer of ID %0d at cycle %0d with no lane entry left",
                                                     offer.id, offer.cycle));
    else void'(mc_lane_banks.pop_front());
  endfunction

  function automatic void mc_pair();
    mc_record_t record;
    mc_offer_t  offer;
    int         d;
    forever begin
      if (mc_records.size() > 0 && mc_records[0].marked) begin
        void'(mc_records.pop_front());
        mc_record_discards++;
        continue;
      end
      if (mc_offers.size() == 0) break;
      if (mc_records.size() == 0) begin
        // force-complete discards an old-bank offer that finds no record
        if (mc_force_effect >= 0 && cycle >= mc_force_effect && mc_lane_banks.size() > 0 &&
            mc_lane_banks[0] == mc_old_bank) begin
          offer = mc_offers.pop_front();
          mc_offer_discards++;
          mc_force_discards++;
          mc_take_offer(offer);
          continue;
        end
        break;
      end
      record = mc_records[0];
      offer  = mc_offers[0];
      d = mc_distance(record.id, offer.id);
      if (d == 0) begin
        void'(mc_records.pop_front());
        void'(mc_offers.pop_front());
        mc_paired++;
        if (record.drop) mc_paired_drops++;
        mc_take_offer(offer);
      end else if (d < MC_HALF) begin
        void'(mc_offers.pop_front());
        mc_offer_discards++;
        mc_take_offer(offer);
      end else begin
        void'(mc_records.pop_front());
        mc_record_discards++;
      end
    end
  endfunction

  // SWITCH ID
  // The last window entering the lanes up to the second cycle after the
  // request cycle, known once that cycle has passed
  function automatic void mc_resolve_switch();
    mc_switch_have_id = mc_have_trimmed;
    mc_switch_id      = mc_trimmed.id;
    mc_old_bank       = mc_trimmed.bank;
    foreach (mc_history[i]) begin
      if (mc_history[i].cycle > mc_request + MC_ENTRY_DELAY - 1) break;
      mc_switch_have_id = 1'b1;
      mc_switch_id      = mc_history[i].id;
      mc_old_bank       = mc_history[i].bank;
    end
    mc_request_open = 1'b0;
  endfunction

  // RELEASES
  // Each force must be followed by one release of the switch ID, alone in
  // its cycle, within the bound after it takes effect. Releases are judged
  // once the bound has passed, because the force is known only at its
  // write response.
  function automatic void mc_judge_releases(input bit closing);
    int found;
    if (!mc_force_checked && (closing || cycle > mc_force_effect + MC_RELEASE_BOUND)) begin
      found = 0;
      foreach (mc_releases[i]) begin
        if (mc_releases[i].checked) continue;
        if (mc_releases[i].cycle < mc_force_effect || mc_releases[i].cycle > mc_force_effect + MC_RELEASE_BOUND) continue;
        mc_releases[i].checked = 1'b1;
        found++;
        if (!mc_switch_have_id)
          mc_fail($sformatf("release of ID %0d at cycle %0d, but no window had entered the lanes", mc_releases[i].id,
                            mc_releases[i].cycle));
        else if (mc_releases[i].id !== mc_switch_id)
          mc_fail($sformatf("release of ID %0d at cycle %0d, expected ID %0d (last window on the old bank)",
                            mc_releases[i].id, mc_releases[i].cycle, mc_switch_id));
        if (mc_releases[i].ready_before)
          mc_fail($sformatf("release at cycle %0d follows a cycle with rtn_ready high", mc_releases[i].cycle));
        $display("release of ID %0d at cycle %0d, %0d cycles after the force took effect at %0d", mc_releases[i].id,
                 mc_releases[i].cycle, mc_releases[i].cycle - mc_force_effect, mc_force_effect);
      end
      if (mc_switch_have_id && found != 1)
        mc_fail($sformatf("%0d releases in cycles %0d to %0d for the force taking effect at %0d, expected one", found,
                          mc_force_effect, mc_force_effect + MC_RELEASE_BOUND, mc_force_effect));
      if (!mc_switch_have_id && found != 0)
        mc_fail($sformatf("%0d releases for a force with no window entered since reset", found));
      mc_force_checked = 1'b1;
    end
    foreach (mc_releases[i]) begin
      if (mc_releases[i].checked) continue;
      if (!closing && (mc_force_effect < 0 || !mc_force_checked) && cycle <= mc_releases[i].cycle + 4 * MC_RELEASE_BOUND)
        continue;
      mc_releases[i].checked = 1'b1;
      mc_fail($sformatf("release of ID %0d at cycle %0d that no force accounts for", mc_releases[i].id,
                        mc_releases[i].cycle));
    end
  endfunction

  always @(posedge clk) begin
    phv_meta_t   meta;
    mc_read_t    read;
    mc_offer_t   offer;
    mc_entry_t   entry;
    mc_release_t release_item;
    int          reads;
    int          expected;
    longint      taken;

    if (!rst_n) begin
      if (mc_watch && mc_reset_seen && pbc_valid !== '0)
        mc_fail($sformatf("pbc_valid %b in reset at cycle %0d", pbc_valid, cycle));
      mc_monitor_reset();
      mc_first_after_reset = 1'b1;
      mc_reset_seen        = 1'b1;
      mc_ready_before      = 1'b0;
    end else if (mc_watch) begin
      // COMMANDS OF THIS CYCLE
      if (pbc_valid[1] === 1'b1 && pbc_valid[0] !== 1'b1)
        mc_fail($sformatf("pbc_valid %b at cycle %0d", pbc_valid, cycle));
      if (mc_first_after_reset && pbc_valid !== '0)
        mc_fail($sformatf("pbc_valid %b in the first cycle after reset (cycle %0d)", pbc_valid, cycle));
      reads = 0;
      for (int k = 0; k < 2; k++) begin
        if (pbc_valid[k] !== 1'b1) continue;
        if (pbc_op[k] === 1'(MC_OP_RELEASE)) begin
          if (pbc_valid !== 2'b01 || mc_due.size() != 0)
            mc_fail($sformatf("release of ID %0d at cycle %0d not alone (pbc_valid %b, %0d read commands owed)",
                              pbc_id[k*ID_W +: ID_W], cycle, pbc_valid, mc_due.size()));
          if (pbc_copies[k*COPIES_W +: COPIES_W] !== '0)
            mc_fail($sformatf("release at cycle %0d with pbc_copies %0d", cycle, pbc_copies[k*COPIES_W +: COPIES_W]));
          release_item.cycle        = cycle;
          release_item.id           = pbc_id[k*ID_W +: ID_W];
          release_item.ready_before = mc_ready_before;
          release_item.checked      = 1'b0;
          mc_releases.push_back(release_item);
          mc_release_state(release_item.id);
          continue;
        end
        reads++;
        if (mc_due.size() == 0) begin
          mc_fail($sformatf("read command of ID %0d (copies %0d) at cycle %0d that no return asks for",
                            pbc_id[k*ID_W +: ID_W], pbc_copies[k*COPIES_W +: COPIES_W], cycle));
          continue;
        end
        read = mc_due.pop_front();
        if (pbc_id[k*ID_W +: ID_W] !== read.id || pbc_copies[k*COPIES_W +: COPIES_W] !== read.copies)
          mc_fail($sformatf("read command in slot %0d at cycle %0d names ID %0d copies %0d, expected ID %0d copies %0d",
                            k, cycle, pbc_id[k*ID_W +: ID_W], pbc_copies[k*COPIES_W +: COPIES_W], read.id,
                            read.copies));
        mc_reads_sent++;
      end
      while (mc_due.size() > 0) begin
        read = mc_due.pop_front();
        mc_fail($sformatf("no read command of ID %0d (copies %0d) at cycle %0d, the cycle after its return", read.id,
                          read.copies, cycle));
      end
      mc_first_after_reset = 1'b0;

      // LANE ENTRIES
      for (int k = 0; k < 2; k++) begin
        if (u_dut.lanes.lane[k].pkt !== 1'b1) continue;
        entry.cycle = cycle;
        entry.id    = u_dut.lanes.lane[k].meta.id;
        entry.bank  = u_dut.lanes.lane[k].bank;
        mc_history.push_back(entry);
        mc_lane_banks.push_back(entry.bank);
      end
      while (mc_history.size() > 0 && mc_history[0].cycle + MC_LANE_HISTORY < cycle) begin
        mc_trimmed      = mc_history.pop_front();
        mc_have_trimmed = 1'b1;
      end

      // RETURNS ACCEPTED, READ COMMANDS OWED NEXT CYCLE
      if (rtn_valid[0] === 1'b1 && rtn_ready === 1'b1) begin
        for (int k = 0; k < 2; k++) begin
          if (rtn_valid[k] !== 1'b1) continue;
          meta = rtn_meta[k*META_W +: META_W];
          mc_accept(meta);
        end
      end

      // BUFFER OFFERS
      if (pbr_ready === 1'b1) begin
        for (int s = 0; s < RD_SEGS; s++) begin
          if (pbr_valid[s] !== 1'b1 || pbr_sop[s] !== 1'b1) continue;
          offer.id    = pbr_id[s*ID_W +: ID_W];
          offer.last  = pbr_last[s];
          offer.cycle = cycle;
          mc_offers.push_back(offer);
        end
      end

      // EGRESS
      if (tx_ready === 1'b1)
        for (int s = 0; s < SEGS; s++) if (tx_valid[s] === 1'b1 && tx_sop[s] === 1'b1) mc_sent++;

      // REGISTER PORT: SWITCH REQUESTS AND FORCES
      if (awvalid && awready) begin
        mc_aw_addr  = awaddr;
        mc_aw_cycle = cycle;
      end
      if (wvalid && wready) begin
        mc_w_data  = wdata;
        mc_w_cycle = cycle;
      end
      if (bvalid && bready) begin
        taken = mc_aw_cycle > mc_w_cycle ? mc_aw_cycle : mc_w_cycle;
        if (mc_aw_addr == 16'(regs.reg_dp_ctrl) && bresp == 2'd0) begin
          if (mc_w_data[1:0] == 2'b01) begin
            mc_judge_releases(1'b1);
            mc_request       = taken;
            mc_request_open  = 1'b1;
            mc_force_effect  = -1;
            mc_force_checked = 1'b1;
          end else if (mc_w_data[1:0] == 2'b10) begin
            mc_force_effect  = taken > mc_request + MC_FORCE_DELAY ? taken : mc_request + MC_FORCE_DELAY;
            mc_force_checked = 1'b0;
          end
        end
        mc_aw_cycle = -1;
        mc_w_cycle  = -1;
        mc_aw_addr  = '0;
      end
      if (mc_request_open && cycle > mc_request + MC_ENTRY_DELAY - 1) mc_resolve_switch();

      mc_pair();
      mc_judge_releases(1'b0);
    end
    mc_ready_before = rtn_ready === 1'b1;
  end

  // COUNTER CHECKS
  // After traffic has settled, the counters must hold what the monitor's
  // pairing gives. DP_ERR takes the paired copies that were neither
  // dropped nor sent, so the three add up to the pairs.
  task automatic mc_expect_counters(input string what, input int mismatch_base = 0, input int sent_base = 0,
                                    input int drops_base = 0);
    bit [31:0] pkts_out;
    bit [31:0] dp_err;
    bit [31:0] mismatch;
    bit [31:0] drops;
    repeat (MC_COUNT_BOUND + 1) @(posedge clk);
    reg_read(regs.reg_count_base + 16'(4 * MC_CNT_PKTS_OUT), pkts_out);
    reg_read(regs.reg_count_base + 16'(4 * MC_CNT_DP_ERR), dp_err);
    reg_read(regs.reg_count_base + 16'(4 * MC_CNT_MISMATCH), mismatch);
    reg_read(regs.reg_count_base + 16'(4 * MC_CNT_DROPS), drops);
    $display("%s: %0d returns accepted, %0d marked, %0d read commands, %0d pairs (%0d with drop), %0d offers and %0d records discarded (%0d by force), %0d sent",
             what, mc_accepted, mc_marked, mc_reads_sent, mc_paired, mc_paired_drops, mc_offer_discards,
             mc_record_discards, mc_force_discards, mc_sent);
    $display("%s: PKTS_OUT %0d, DROPS %0d, DP_ERR %0d, MAU_MISMATCH %0d", what, pkts_out, drops, dp_err, mismatch);
    if (mismatch !== 32'(mismatch_base + mc_offer_discards + mc_record_discards))
      mc_fail($sformatf("%s: MAU_MISMATCH reads %0d, the pairing rule gives %0d", what, mismatch,
                        mismatch_base + mc_offer_discards + mc_record_discards));
    if (pkts_out !== 32'(sent_base + mc_sent))
      mc_fail($sformatf("%s: PKTS_OUT reads %0d, %0d SOPs were taken on the egress", what, pkts_out,
                        sent_base + mc_sent));
    if (drops !== 32'(drops_base + mc_paired_drops))
      mc_fail($sformatf("%s: DROPS reads %0d, %0d paired copies carry drop", what, drops,
                        drops_base + mc_paired_drops));
    if (mc_sent + mc_paired_drops > mc_paired)
      mc_fail($sformatf("%s: %0d copies sent and %0d dropped from only %0d pairs", what, mc_sent, mc_paired_drops,
                        mc_paired));
    if (mc_records.size() != 0 || mc_offers.size() != 0)
      mc_fail($sformatf("%s: %0d records and %0d offers still wait at pairing after traffic settled", what,
                        mc_records.size(), mc_offers.size()));
    mc_judge_releases(1'b1);
  endtask

  // Nothing is owed on any port: the buffer offered what the commands asked
  // for and the egress took it
  task automatic mc_settle(input int quiet_cycles = 200);
    int quiet;
    int mark;
    quiet = 0;
    mark  = -1;
    while (quiet < quiet_cycles) begin
      @(posedge clk);
      if (mc_sent + mc_accepted + mc_offers.size() + mc_records.size() != mark || |tx_valid || |pbr_valid ||
          |rtn_valid) begin
        mark  = mc_sent + mc_accepted + mc_offers.size() + mc_records.size();
        quiet = 0;
      end else begin
        quiet++;
      end
    end
  endtask

  // SCENARIO HOOKS
  localparam int MC_SETTLE_LIMIT = 200000;   // cycles a phase may take to go quiet
  localparam int MC_RECORD_QUEUE = 18;       // records the deparser holds before rtn_ready falls

  int mc_lose_from;                          // lane entries from this cycle on lose their returns, -1 for none

  task automatic mc_begin();
    mc_watch        = 1'b1;
    mc_lose_from = -1;
  endtask

  // Sends the next count packets and waits for all their PHVs
  task automatic mc_send(input int count);
    int total;
    total = tb_sent_count() + count;
    tb_send_limit(total);
    u_rx.enable = 1'b1;
    while (u_mau.phvs < total) @(posedge clk);
  endtask

  // Waits until the ports have been quiet for a while, the receive side
  // is idle and match-action holds nothing it may send
  task automatic mc_quiet(input string what);
    longint start;
    start = cycle;
    while (u_rx.open_index >= 0 || u_rx.have_next || (u_mau.pending() != 0 && u_mau.stall_percent < 100)) begin
      @(posedge clk);
      if (cycle - start > MC_SETTLE_LIMIT) $fatal(1, "%s: traffic still running after %0d cycles", what, cycle - start);
    end
    mc_settle();
  endtask

  // Waits until count more returns of this ID have been accepted
  task automatic mc_wait_returns(input int id, input int count);
    int seen;
    seen = 0;
    while (seen < count) begin
      @(posedge clk);
      if (rtn_valid[0] === 1'b1 && rtn_ready === 1'b1)
        for (int k = 0; k < 2; k++)
          if (rtn_valid[k] === 1'b1 && int'(rtn_meta[k*META_W +: ID_W]) == id) seen++;
    end
  endtask

  task automatic mc_status(output bit [31:0] status);
    reg_read(regs.reg_status, status);
  endtask

  task automatic mc_expect_pending(input string what);
    bit [31:0] status;
    mc_status(status);
    if (!status[2]) mc_fail($sformatf("%s: STATUS %h shows no switch pending", what, status));
  endtask

  // The switch must have ended, with its interrupt bit, which is cleared
  task automatic mc_expect_ended(input string what, input bit mismatch_irq);
    bit [31:0] status;
    bit [31:0] irq_status;
    int        polls;
    polls = 0;
    do begin
      mc_status(status);
      polls++;
    end while (status[2] && polls < 200);
    if (status[2]) mc_fail($sformatf("%s: STATUS %h, the switch is still pending", what, status));
    repeat (MC_COUNT_BOUND + 1) @(posedge clk);
    reg_read(regs.reg_irq_status, irq_status);
    if (!irq_status[MC_IRQ_END]) mc_fail($sformatf("%s: IRQ_STATUS %h without the switch end bit", what, irq_status));
    if (irq_status[MC_IRQ_MISMATCH] !== mismatch_irq)
      mc_fail($sformatf("%s: IRQ_STATUS %h, return mismatch bit expected %b", what, irq_status, mismatch_irq));
    reg_write(regs.reg_irq_status, 32'h42);
  endtask

  // Counter bases at the start of a phase, so each phase is judged alone
  task automatic mc_phase_check(input string what, input int mismatch_expected);
    mc_expect_counters(what);
    if (mismatch_expected >= 0 && mc_offer_discards + mc_record_discards != mismatch_expected)
      mc_fail($sformatf("%s: the pairing rule discards %0d in all, the scenario gives %0d", what,
                        mc_offer_discards + mc_record_discards, mismatch_expected));
  endtask

  function automatic void mc_run_setup();
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 30;
    u_rx.start_percent = 40;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 24;
    u_mau.pair_percent = 50;
    u_tx.ready_mode    = 1;
  endfunction

  // MALFORMED GROUPS
  // Every kind of bad group, phase by phase, with the discards each must
  // give: fewer returns than the count leave their offers to the next
  // record, extra returns are marked, a group split by another ID has its
  // late copy marked and its unpaired offer discarded, and a lost group at
  // the end of traffic stays in the buffer until the next read walks past.
  localparam int MC_MALFORMED_ROUNDS = 6;

  task automatic test_mc_malformed();
    int seq;
    int expected;
    mc_run_setup();
    reg_write(regs.reg_irq_enable, 32'h2);
    configure();
    expected = 0;

    // FEWER, MORE, SPLIT, LOST, DROP
    for (int round = 0; round < MC_MALFORMED_ROUNDS; round++) begin
      seq = tb_sent_count();
      for (int i = 0; i < 16; i += 2) tb_mc_group_at(seq + i, i % 3, i % 3 + 1);
      tb_mc_group_at(seq + 1, 3, 2);            // two of four: two offers discarded
      tb_mc_group_at(seq + 3, 1, 4);            // four of two: two records marked
      tb_mc_group_at(seq + 5, 2, 3);            // copy 1 after the next packet's group
      tb_mc_late_at(seq + 5, 1, seq + 6);
      tb_mc_group_at(seq + 6, round % 4, round % 4 + 1);
      tb_mc_group_at(seq + 8, 2, 0);            // lost inside traffic: one offer discarded
      tb_mc_group_at(seq + 10, 4, 5);
      tb_mc_drop_at(seq + 10, 1);
      tb_mc_drop_at(seq + 10, 4);
      tb_mc_group_at(seq + 11, 0, 2);           // one extra copy of a unicast packet
      tb_mc_group_at(seq + 13, 1, 2);           // the second copy after two later packets
      tb_mc_late_at(seq + 13, 1, seq + 15);
      expected += 2 + 2 + 2 + 1 + 1 + 2;
      mc_send(16);
    end
    mc_quiet("malformed groups");
    mc_phase_check("malformed groups", expected);

    // LOST GROUP AT THE END OF TRAFFIC
    // Nothing names it, so it is neither offered nor counted until the next
    // read command walks past it.
    seq = tb_sent_count();
    tb_mc_group_at(seq, 1, 2);
    tb_mc_group_at(seq + 1, 3, 0);
    mc_send(2);
    mc_quiet("lost group at the end of traffic");
    mc_phase_check("lost group at the end of traffic", expected);
    if (mc_lane_banks.size() != 1)
      mc_fail($sformatf("lost group at the end of traffic: %0d packets unfinished, expected the lost one alone",
                        mc_lane_banks.size()));
    tb_mc_group_at(seq + 2, 2, 3);
    mc_send(4);
    mc_quiet("traffic after the lost group");
    expected += 1;
    mc_phase_check("traffic after the lost group", expected);
    expect_irq(MC_IRQ_MISMATCH, 1'b1, "malformed groups");

    mc_send(tb_rx_pending());
    mc_quiet("remaining traffic");
    finish_test(1'b0);
  endtask

  function automatic int mc_taken_of(input int seq);
    return mc_accepted_of.exists(seq & 16'hFFFF) ? mc_accepted_of[seq & 16'hFFFF] : 0;
  endfunction

  // Holds the return port once count returns of the packet are in
  task automatic mc_hold_after(input int seq, input int count);
    u_mau.stall_percent = 0;
    while (mc_taken_of(seq) < count) @(posedge clk);
    u_mau.stall_percent = 100;
    repeat (4) @(posedge clk);
  endtask

  task automatic mc_force(input string what);
    bank_ctrl_expect(BANK_FORCE, 2'd0, what);
  endtask

  // Polls STATUS until the switch has ended
  task automatic mc_await_end(input string what);
    bit [31:0] status;
    int        polls;
    polls = 0;
    do begin
      mc_status(status);
      if (++polls > BANK_POLL_LIMIT) $fatal(1, "%s: the switch never ended", what);
    end while (status[2]);
  endtask

  // SWITCHES AROUND GROUPS
  // A switch requested with a group half returned waits for its last copy.
  // Force-complete with a group half returned discards its offers that find
  // no record, and the copies returned after the release are marked. Then
  // force-complete releases old-bank packets that have no returns at all.
  // Last, the release meets new-bank returns whose reads are already past
  // its ID, so it leaves the last read command alone.
  localparam int MC_BANK_GROUP   = 8;
  localparam int MC_BANK_HOLD    = 400;
  localparam int MC_BANK_LOST    = 6;
  localparam int MC_BANK_TRAFFIC = 30;
  localparam int MC_BANK_STREAM  = 40;     // new-bank packets behind the lost one

  // The return port is held a few returns after the threshold, because
  // match-action has loaded more by then
  function automatic void mc_expect_half(input int taken, input string what);
    if (taken < 2 || taken > MC_BANK_GROUP - 2)
      mc_fail($sformatf("%s: %0d of the group's %0d copies were in when the return port was held", what, taken,
                        MC_BANK_GROUP));
  endfunction

  task automatic test_mc_bank();
    int     seq;
    int     taken;
    int     expected;
    int     waiting;
    int     pace;
    longint request;
    mc_run_setup();
    reg_write(regs.reg_irq_enable, 32'h42);
    configure();
    load_bank("", 1);
    expected = 0;
    mc_send(MC_BANK_TRAFFIC);
    mc_quiet("traffic before the switches");

    // REQUEST WITH A GROUP HALF RETURNED
    seq = tb_sent_count();
    tb_mc_group_at(seq, MC_BANK_GROUP - 1, MC_BANK_GROUP);
    u_mau.stall_percent = 100;
    mc_send(1);
    mc_hold_after(seq, MC_BANK_GROUP / 2 - 2);
    taken = mc_taken_of(seq);
    mc_expect_half(taken, "switch with a group half returned");
    bank_request_switch("switch with a group half returned");
    repeat (MC_BANK_HOLD) @(posedge clk);
    mc_expect_pending("switch with a group half returned");
    u_mau.stall_percent = 0;
    mc_quiet("switch with a group half returned");
    mc_expect_ended("switch with a group half returned", 1'b0);
    mc_phase_check("switch with a group half returned", expected);
    $display("switch with a group half returned: %0d of %0d copies in at the request", taken, MC_BANK_GROUP);

    // FORCE WITH A GROUP HALF RETURNED
    // The packet behind the group has no return, so only force-complete
    // ends the switch.
    mc_send(MC_BANK_TRAFFIC);
    mc_quiet("traffic on the new bank");
    seq = tb_sent_count();
    tb_mc_group_at(seq, MC_BANK_GROUP - 1, MC_BANK_GROUP);
    tb_mc_group_at(seq + 1, 1, 0);
    u_mau.stall_percent = 100;
    mc_send(2);
    mc_hold_after(seq, MC_BANK_GROUP / 2 - 2);
    taken = mc_taken_of(seq);
    mc_expect_half(taken, "force with a group half returned");
    bank_request_switch("force with a group half returned");
    repeat (MC_BANK_HOLD) @(posedge clk);
    mc_expect_pending("force with a group half returned");
    mc_force("force with a group half returned");
    mc_await_end("force with a group half returned");
    u_mau.stall_percent = 0;
    mc_quiet("force with a group half returned");
    mc_expect_ended("force with a group half returned", 1'b1);
    expected += 2 * (MC_BANK_GROUP - taken) + 1;
    mc_phase_check("force with a group half returned", expected);
    if (mc_force_discards < MC_BANK_GROUP - taken + 1)
      mc_fail($sformatf("force with a group half returned: %0d forced discards, %0d offers found no record",
                        mc_force_discards, MC_BANK_GROUP - taken + 1));

    // FORCE WITH OLD-BANK PACKETS WITHOUT RETURNS
    mc_send(MC_BANK_TRAFFIC);
    mc_quiet("traffic after the forced end");
    seq = tb_sent_count();
    for (int i = 0; i < MC_BANK_LOST; i++) tb_mc_group_at(seq + i, i % 4, 0);
    mc_send(MC_BANK_LOST);
    bank_request_switch("force with no returns");
    repeat (MC_BANK_HOLD) @(posedge clk);
    mc_expect_pending("force with no returns");
    mc_force("force with no returns");
    mc_await_end("force with no returns");
    mc_quiet("force with no returns");
    mc_expect_ended("force with no returns", 1'b1);
    expected += MC_BANK_LOST;
    mc_phase_check("force with no returns", expected);

    // FORCE WITH RETURNS WAITING
    // The old bank ends with a lost packet, and the new-bank returns behind
    // it are held until the force write is on the register port. Their read
    // commands then name IDs past the release, and returns still wait at the
    // port when the release leaves. The returns stay held until then,
    // because a read that walks past the lost packet ends the switch.
    seq = tb_sent_count();
    tb_mc_group_at(seq, 0, 0);
    for (int i = 1; i <= MC_BANK_STREAM; i++) tb_mc_group_at(seq + i, 0, 1);
    u_mau.stall_percent = 100;
    mc_send(1);
    bank_request_switch("force with returns waiting");
    request        = u_axi.write_taken;
    pace           = u_rx.pace_mode;
    u_rx.pace_mode = 0;                      // line rate
    mc_send(MC_BANK_STREAM);
    repeat (MC_BANK_HOLD) @(posedge clk);
    mc_expect_pending("force with returns waiting");
    waiting = u_mau.pending();
    fork
      mc_force("force with returns waiting");
      begin
        do @(posedge clk); while (awvalid !== 1'b1);
        u_mau.stall_percent = 0;
      end
    join
    $display("force with returns waiting: request at %0d, force written at %0d with %0d returns held", request,
             u_axi.write_taken, waiting);
    if (waiting < MC_BANK_STREAM)
      mc_fail($sformatf("force with returns waiting: %0d returns held at the force, expected %0d", waiting,
                        MC_BANK_STREAM));
    mc_await_end("force with returns waiting");
    mc_quiet("force with returns waiting");
    u_rx.pace_mode = pace;
    mc_expect_ended("force with returns waiting", 1'b1);
    expected += 1;
    mc_phase_check("force with returns waiting", expected);

    // NEW-BANK TRAFFIC
    mc_send(MC_BANK_TRAFFIC);
    mc_quiet("traffic after the last switch");
    mc_phase_check("traffic after the last switch", expected);
    mc_send(tb_rx_pending());
    mc_quiet("remaining traffic");
    finish_test(1'b0);
  endtask

  // RESET
  // Reset lands for one cycle with a group half returned and partly sent,
  // then for several cycles from the cycle after a return that asks for a
  // read command. A stray return is offered from the last reset edge of the
  // second. rtn_ready is low in the first cycle after reset, so the stray is
  // taken in the second cycle and its read command leaves in the third.
  localparam int MC_RESET_GROUP = 10;
  localparam int MC_RESET_LONG  = 7;                  // reset cycles of the second reset
  localparam bit [ID_W-1:0] MC_RESET_STRAY_ID = '1;   // older than ID 0, so the first packet's return is newer
  localparam int MC_RESET_STRAY_COPIES = 1;

  task automatic mc_reset(input int cycles, input string what);
    u_rx.enable = 1'b0;
    u_mau.stall_percent = 0;
    reset_begin();
    reset_end(cycles);
    reg_expect_first(regs.reg_status, 32'h0, what);
  endtask

  task automatic test_mc_reset();
    int        seq;
    bit [31:0] value;
    mc_run_setup();
    configure();
    mc_send(10);
    mc_quiet("traffic before the reset");

    // RESET INSIDE A GROUP
    seq = tb_sent_count();
    tb_mc_group_at(seq, MC_RESET_GROUP - 1, MC_RESET_GROUP);
    u_mau.stall_percent = 100;
    mc_send(1);
    mc_hold_after(seq, MC_RESET_GROUP / 2);
    while (mc_sent == 0) @(posedge clk);
    mc_reset(1, "one-cycle reset inside a group");
    for (int i = 0; i < COUNTERS; i++) reg_expect(regs.reg_count_base + 16'(4 * i), 32'h0);

    // RESET AFTER A RETURN THAT ASKS FOR A COMMAND
    configure();
    seq = tb_sent_count();
    tb_mc_group_at(seq, 3, 4);
    u_mau.stall_percent = 100;
    mc_send(1);
    u_mau.stall_percent = 0;
    do @(posedge clk);
    while (!(rtn_valid[0] === 1'b1 && rtn_ready === 1'b1));
    u_rx.enable = 1'b0;
    reset_begin();
    repeat (MC_RESET_LONG - 1) @(posedge clk);

    // STRAY RETURN IN THE FIRST CYCLE AFTER RESET
    @(negedge clk);
    tb_mc_stray(MC_RESET_STRAY_ID, MC_RESET_STRAY_COPIES, 1);
    @(posedge clk);
    rst_n <= 1'b1;
    $display("reset of %0d cycles, last reset edge at cycle %0d", MC_RESET_LONG, cycle);
    @(posedge clk);
    if (rtn_valid[0] !== 1'b1 || rtn_meta[ID_W-1:0] !== MC_RESET_STRAY_ID)
      mc_fail($sformatf("the stray return is not offered in the first cycle after reset (rtn_valid %b, ID %0d)",
                        rtn_valid, rtn_meta[ID_W-1:0]));
    if (rtn_ready !== 1'b0) mc_fail("rtn_ready high in the first cycle after reset");
    if (pbc_valid !== '0) mc_fail($sformatf("pbc_valid %b in the first cycle after reset", pbc_valid));
    @(posedge clk);
    if (rtn_valid[0] !== 1'b1 || rtn_ready !== 1'b1)
      mc_fail($sformatf("the stray return is not taken in the second cycle after reset (rtn_valid %b, rtn_ready %b)",
                        rtn_valid, rtn_ready));
    if (pbc_valid !== '0) mc_fail($sformatf("pbc_valid %b in the second cycle after reset", pbc_valid));
    @(posedge clk);
    if (pbc_valid !== 2'b01 || pbc_op[0] !== 1'(MC_OP_READ) || pbc_id[ID_W-1:0] !== MC_RESET_STRAY_ID ||
        pbc_copies[COPIES_W-1:0] !== COPIES_W'(MC_RESET_STRAY_COPIES))
      mc_fail($sformatf({"no read command of the stray return in the third cycle after reset (pbc_valid %b, ",
                         "op %b, ID %0d, copies %0d)"}, pbc_valid, pbc_op, pbc_id[ID_W-1:0],
                        pbc_copies[COPIES_W-1:0]));
    repeat (2) @(posedge clk);
    if (mc_reads_sent != 1) mc_fail($sformatf("%0d read commands after the stray return, expected one", mc_reads_sent));

    // TRAFFIC AFTER THE RESETS
    // The stray record is older than the first offer and is discarded.
    configure();
    mc_send(tb_rx_pending());
    mc_quiet("traffic after the resets");
    mc_phase_check("traffic after the resets", 1);
    finish_test(1'b0);
  endtask

  // M1: MORE THAN 2^15 PACKETS HELD
  // The egress is held while line-rate traffic with groups and lost
  // returns fills the buffer past half the ID range, then released. Only the
  // lost returns may be counted as mismatches.
  localparam int MC_M1_GROUP_EVERY = 37;
  localparam int MC_M1_LOST_EVERY  = 101;
  localparam int MC_M1_HELD        = (1 << (ID_W - 1)) + 1000;

  task automatic test_mc_m1();
    int total;
    int lost;
    int held_max;
    total = tb_rx_pending();
    if (total < MC_M1_HELD + 100) $fatal(1, "M1: %0d packets, at least %0d needed", total, MC_M1_HELD + 100);
    lost = 0;
    for (int seq = 1; seq < total - 1; seq++) begin
      if (seq % MC_M1_LOST_EVERY == 0) begin
        tb_mc_group_at(seq, seq % 3, 0);
        lost++;
      end else if (seq % MC_M1_GROUP_EVERY == 0) begin
        tb_mc_group_at(seq, 1 + seq % 3, 2 + seq % 3);
      end
    end
    u_rx.pace_mode     = 0;
    u_pbuf.full_beats  = 1'b1;
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 12;
    u_mau.pair_percent = 100;
    u_tx.ready_mode    = 0;
    configure();

    // HOLD
    u_tx.ready_mode = 3;
    tb_send_limit(-1);
    u_rx.enable = 1'b1;
    while (tb_sent_count() < MC_M1_HELD) @(posedge clk);
    held_max = tb_sent_count() - mc_finished;
    $display("M1: %0d packets written with the egress held, %0d sent, %0d unfinished", tb_sent_count(), mc_sent,
             held_max);
    if (held_max <= (1 << (ID_W - 1))) mc_fail($sformatf("M1: only %0d packets held", held_max));

    // RELEASE
    u_tx.ready_mode = 0;
    while (tb_rx_pending() > 0) @(posedge clk);
    mc_quiet("M1 after the release");
    mc_phase_check("M1 after the release", lost);
    finish_test(1'b0);
  endtask

  // M2: ORDER BREAKS, TWO RETURNS A CYCLE, THEN SWITCHES
  // A copy returned after the next packet's return is marked and sends no
  // second read command, so no second last offer shifts the banks. Each
  // round splits one group by another ID and returns one copy after two
  // later groups, then the banks switch.
  localparam int MC_M2_ROUNDS = 3;
  localparam int MC_M2_BREAKS = 6;

  task automatic test_mc_m2();
    int seq;
    int expected;
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 10;
    u_rx.start_percent = 60;
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 6;
    u_mau.pair_percent = 100;
    u_tx.ready_mode    = 1;
    reg_write(regs.reg_irq_enable, 32'h42);
    configure();
    load_bank("", 1);
    expected = 0;
    for (int round = 0; round < MC_M2_ROUNDS; round++) begin
      for (int i = 0; i < MC_M2_BREAKS; i++) begin
        seq = tb_sent_count();
        tb_mc_group_at(seq, 1, 2);                // X0 Y X1: the review's case
        tb_mc_late_at(seq, 1, seq + 1);
        tb_mc_group_at(seq + 2, 2, 3);            // third copy after two later groups
        tb_mc_late_at(seq + 2, 2, seq + 4);
        tb_mc_group_at(seq + 3, 1, 2);
        tb_mc_group_at(seq + 4, 0, 1);
        expected += 4;
        mc_send(6);
      end
      mc_quiet($sformatf("M2 round %0d", round));
      mc_phase_check($sformatf("M2 round %0d", round), expected);
      bank_request_switch($sformatf("M2 switch %0d", round));
      mc_send(20);
      mc_quiet($sformatf("M2 after switch %0d", round));
      mc_expect_ended($sformatf("M2 switch %0d", round), 1'b1);
      mc_phase_check($sformatf("M2 after switch %0d", round), expected);
    end
    mc_send(tb_rx_pending());
    mc_quiet("M2 remaining traffic");
    finish_test(1'b0);
  endtask

  // M3: RETURNS THAT CAN NEVER MEET AN OFFER
  // The returns of more old-bank packets than the record queue holds come
  // after force-complete released their packets, and a group returns more
  // copies than its count. Both are marked, discarded at the pairing head,
  // and traffic behind them must flow.
  localparam int MC_M3_LATE   = 2 * MC_RECORD_QUEUE;
  localparam int MC_M3_EXTRA  = 30;

  task automatic test_mc_m3();
    int seq;
    int late_returns;
    int expected;
    mc_run_setup();
    reg_write(regs.reg_irq_enable, 32'h42);
    configure();
    load_bank("", 1);
    expected = 0;
    mc_send(20);
    mc_quiet("M3 traffic before");

    // LATE OLD-BANK RETURNS
    seq = tb_sent_count();
    late_returns = 0;
    for (int i = 0; i < MC_M3_LATE; i++) begin
      tb_mc_group_at(seq + i, i % 3, i % 3 + 1);
      late_returns += i % 3 + 1;
    end
    u_mau.stall_percent = 100;
    mc_send(MC_M3_LATE);
    bank_request_switch("M3 switch with every return held");
    repeat (MC_BANK_HOLD) @(posedge clk);
    mc_expect_pending("M3 switch with every return held");
    mc_force("M3 switch with every return held");
    mc_await_end("M3 switch with every return held");
    u_mau.stall_percent = 0;
    mc_send(40);
    mc_quiet("M3 late returns");
    mc_expect_ended("M3 late returns", 1'b1);
    expected += MC_M3_LATE + late_returns;
    mc_phase_check("M3 late returns", expected);
    if (mc_marked < late_returns)
      mc_fail($sformatf("M3: %0d returns marked, %0d came after the release", mc_marked, late_returns));

    // MORE COPIES THAN THE COUNT
    seq = tb_sent_count();
    tb_mc_group_at(seq + 1, 0, MC_M3_EXTRA);
    tb_mc_group_at(seq + 3, 1, MC_M3_EXTRA);
    expected += 2 * MC_M3_EXTRA - 3;
    mc_send(40);
    mc_quiet("M3 extra copies");
    mc_phase_check("M3 extra copies", expected);
    mc_send(tb_rx_pending());
    mc_quiet("M3 remaining traffic");
    finish_test(1'b0);
  endtask

  // M4: THE RELEASE ID AND ITS TIME
  // The windows entering in the two cycles after a request are old-bank,
  // so the release must name the last of them. Their returns are lost, and
  // force-complete must end the switch. Then force-complete is written
  // early, and a group returned before it takes effect must leave whole.
  bit     mc_lost_ids[int];
  longint mc_lost_cycle[int];

  task automatic mc_lose_entry(input int id, input longint at);
    if (mc_lost_ids.exists(id)) return;
    mc_lost_ids[id]   = 1'b1;
    mc_lost_cycle[id] = at;
    tb_mc_group_at(id, 0, 0);
  endtask

  always @(posedge clk) begin
    if (rst_n && mc_watch && mc_lose_from >= 0 && cycle >= mc_lose_from)
      for (int k = 0; k < 2; k++)
        if (u_dut.lanes.lane[k].pkt === 1'b1) mc_lose_entry(int'(u_dut.lanes.lane[k].meta.id), cycle);
  end

  task automatic test_mc_m4();
    int     seq;
    int     expected;
    int     old_lost;
    int     sent_before;
    longint request;
    longint forced;
    u_rx.pace_mode     = 0;
    u_pbuf.full_beats  = 1'b1;
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 12;
    u_mau.pair_percent = 100;
    u_tx.ready_mode    = 0;
    reg_write(regs.reg_irq_enable, 32'h42);
    configure();
    load_bank("", 1);
    expected = 0;

    // RETURNS LOST AFTER THE REQUEST
    seq = tb_sent_count();
    tb_send_limit(seq + 600);
    u_rx.enable = 1'b1;
    while (u_mau.phvs < seq + 200) @(posedge clk);
    bank_request_switch("M4 returns lost after the request");
    request = u_axi.write_taken;
    mc_lose_from = request + 1;
    foreach (mc_history[i]) if (mc_history[i].cycle > request) mc_lose_entry(int'(mc_history[i].id), mc_history[i].cycle);
    tb_send_limit(tb_sent_count());
    repeat (2000) @(posedge clk);
    mc_lose_from = -1;
    old_lost = 0;
    foreach (mc_lost_cycle[id]) if (mc_lost_cycle[id] <= request + MC_ENTRY_DELAY - 1) old_lost++;
    $display("M4: %0d windows entered in the two cycles after the request at %0d, %0d after them", old_lost, request,
             mc_lost_ids.size() - old_lost);
    if (old_lost == 0) mc_fail("M4: no window entered in the two cycles after the request");
    mc_expect_pending("M4 returns lost after the request");
    mc_force("M4 returns lost after the request");
    mc_await_end("M4 returns lost after the request");
    mc_quiet("M4 returns lost after the request");
    mc_expect_ended("M4 returns lost after the request", 1'b1);
    expected += old_lost;
    mc_phase_check("M4 returns lost after the request", expected);

    // NEW-BANK PACKETS LEFT WITHOUT RETURNS
    mc_send(100);
    mc_quiet("M4 traffic after the forced end");
    expected += mc_lost_ids.size() - old_lost;
    mc_phase_check("M4 traffic after the forced end", expected);

    // FORCE WRITTEN EARLY
    seq = tb_sent_count();
    sent_before = mc_sent;
    tb_mc_group_at(seq, 3, 4);
    tb_mc_group_at(seq + 1, 0, 0);
    u_mau.stall_percent = 100;
    mc_send(2);
    bank_request_switch("M4 force written early");
    request = u_axi.write_taken;
    mc_force("M4 force written early");
    forced = u_axi.write_taken;
    u_mau.stall_percent = 0;
    while (mc_taken_of(seq) < 4) @(posedge clk);
    $display("M4: request at %0d, force written at %0d, the group's returns in by %0d", request, forced, cycle);
    if (cycle + 16 >= request + MC_FORCE_DELAY)
      mc_fail($sformatf("M4: the group's returns were not in well before the force took effect at %0d",
                        request + MC_FORCE_DELAY));
    mc_await_end("M4 force written early");
    mc_quiet("M4 force written early");
    mc_expect_ended("M4 force written early", 1'b1);
    expected += 1;
    mc_phase_check("M4 force written early", expected);
    if (mc_sent - sent_before != 4)
      mc_fail($sformatf("M4: %0d copies of the group returned before the force left, expected 4", mc_sent - sent_before));
    mc_send(tb_rx_pending());
    mc_quiet("M4 remaining traffic");
    finish_test(1'b0);
  endtask

  // DISPATCH
  task automatic test_mc_err();
    mc_begin();
    case (test_name)
      "mc_malformed": test_mc_malformed();
      "mc_bank":      test_mc_bank();
      "mc_reset":     test_mc_reset();
      "mc_m1":        test_mc_m1();
      "mc_m2":        test_mc_m2();
      "mc_m3":        test_mc_m3();
      "mc_m4":        test_mc_m4();
      default:        $fatal(1, "no multicast error test named %s", test_name);
    endcase
  endtask
