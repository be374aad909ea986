Andesite-PPU architecture notes
===============================

Andesite-PPU takes the 2,048-bit MAC client bus of one 400 GbE port group,
parses the first 256 bytes of every packet in two identical 12-stage lanes,
and sends a 4,096-bit PHV to the match-action pipeline. The PHV comes back,
is paired with the packet held in the external packet buffer, and the
deparser rebuilds the headers and realigns the body onto the egress bus.
Everything runs on one 333 MHz clock with one synchronous reset.

The lanes start from "HyperParser: A High-Performance Parser Architecture
for Next Generation Programmable Switch and SmartNIC" (section 2.2, Basic
Idea). We use a wide word instead of a faster clock, gather the few
protocol bits that pick the next state with an inverse butterfly (32 bits
are enough for the classic parse graphs), and place fields with a Benes
network rather than a crossbar. Its parse depths of 190 bytes in a switch
ASIC and 504 in a NIC controller (section 2.1) are why the window is 256
bytes.

Block diagram
-------------

::

   rx bus ──► ppu_seg ──► ppu_hq ──► lane 0: stage 0 … stage 11 ──► ppu_phv ──► PHV out (2 slots)
     │           │                   lane 1: stage 0 … stage 11 ──┘     │
     │           └──► packet buffer write                                 └──► readback ──┐
     │                                                                                     │
   PHV return (2 slots) ──► ppu_dprs ◄── packet buffer read (6 segments)                  │
                              │  header engines ──► realigner ──► egress bus (4 segments)  │
   AXI4-Lite ──► ppu_cfg ─────┴──► maintenance slots via ppu_hq, bank switch, counters ◄───┘

Rates
-----

We size everything from the minimum frame. A 64-byte frame with preamble
and gap is 84 wire bytes, so 400 Gb/s is 595.2 Mpps, or 1.786 packets a
cycle at 333 MHz. Two lanes that each take one window a cycle give 2
packets a cycle, and the spare 0.214 windows a cycle pays for the
maintenance slots (at most one every 16 cycles, two windows each).

Line rate in every test is a deficit meter of 150 wire bytes a cycle with
the credit capped at four minimum frames, which lets four minimum frames
start in one beat and lets a jumbo frame start at once.

Units
-----

========== ==============================================================
Unit       Job
========== ==============================================================
ppu_seg    Packet IDs, timestamps, header windows, packet buffer write port
ppu_hq     16-window queue, two-lane dispatch, maintenance slot insertion
ppu_align  256-byte barrel shifter to a 64-byte lookahead (stage c0)
ppu_key    Key byte picks and the 64-bit inverse butterfly (c1)
ppu_tcam   32 ternary entries a stage, shared by both lanes (c2)
ppu_len    Next offset, stack counters and bounds (c1 to c3)
ppu_xtr    64-byte Benes extraction into one PHV slice (c4 to c6)
ppu_csum   IPv4 verify and checksum state (parse), checksum rewrite (deparse)
ppu_phv    Merge of the stage results, metadata, L4 body sums
ppu_dprs   Bank state, deparse programs, header engines, realigner
ppu_cfg    AXI4-Lite registers, commits, readback, counters, interrupt,
           PTP and INT settings
ppu_ram    RAM wrappers and macro mapping
========== ==============================================================

Most units are split into modules of their own:

- ppu_parser holds the two lanes of ppu_stage instances, its lane entry
  (ppu_parser_entry, with both start entries), its lane end
  (ppu_parser_end) and one result delay line for each stage
  (ppu_parser_dly). The delay lines are plain shift registers, so each can
  be laid out as a unit. ppu_stage holds ppu_align, ppu_key, ppu_tcam, ppu_len, ppu_xtr
  and ppu_csum_parse for both lanes, with the wide action RAMs. ppu_xtr
  uses the byte Benes network ppu_benes, built from ppu_benes_col columns.
- ppu_phv assembles each lane in ppu_phv_lane, with the L4 body sums in
  ppu_csum_l4.
- ppu_dprs holds the bank state and switch end (ppu_dprs_bank), the deparse
  programs of both banks (ppu_dprs_prog), the return port and
  header engines (ppu_dprs_hdr, with two ppu_dprs_eng engines, each of a
  template unit ppu_dprs_eng_tmpl with the Benes columns, a region unit
  ppu_dprs_eng_region with the compaction ppu_dprs_cmp, and a checksum unit
  ppu_dprs_eng_csum with the checksum rewrite ppu_csum_upd) and the realigner (ppu_dprs_rlgn around the datapath
  ppu_dprs_rlgn_core, which holds the pairing stage ppu_dprs_pair, the
  store ppu_dprs_rlgn_store, the egress plan ppu_dprs_rlgn_plan and the
  output stage ppu_dprs_rlgn_output with the funnel shifters ppu_dprs_fnl
  and the egress skid buffer ppu_dprs_rlgn_skid).
- ppu_cfg splits into the command path (ppu_cfg_cmd) and the counters and
  interrupt status (ppu_cfg_evt).
- The RAM wrappers are ppu_ram_sp (single port) and ppu_ram_1r1w (one read,
  one write), with simulation models of the PDK macros in ``rtl/ram``.

Units talk through SystemVerilog interfaces with modports (ppu_win_if,
ppu_lane_if, ppu_slot_if, ppu_lane_out_if, ppu_rdbk_if, ppu_phv_if,
ppu_hdr_if, ppu_dcfg_if, ppu_evt_if, ppu_axil_if and the segment bus
ppu_sbus_if). Inside the header engine the units meet on ppu_tmpl_if,
ppu_tmpl_read_if and ppu_region_if, and inside the realigner core on
ppu_dprs_rlgn_fill_if, ppu_dprs_rlgn_window_if, ppu_dprs_rlgn_plan_if and
ppu_dprs_rlgn_egress_if. Only ppu_top has flat ports. The realigner core
keeps flat ports too, for its unit bench and its proofs.

Ingress
-------

ppu_seg sees every beat of the bus. Only one packet can be open across a
beat boundary, the one that reaches segment 3 without an EOP, so the window
builder keeps a single partial window. The SOP beat is rotated at segment
granularity, because packets start on segment boundaries, and the rest of
the window comes from the first segments of the packet's next data beat.
Up to four windows complete in a cycle and go to ppu_hq in packet order.
The packet buffer write port repeats the bus after a fixed delay, which
leaves time to mark the EOP of a packet whose window found the queue full.

ppu_hq is a circular buffer of 16 windows with four write ports and two
read ports. The two lanes are fed in lockstep, oldest window to lane 0, so
the two PHVs of a cycle leave in order without any reordering logic.

The parse lanes
---------------

A lane never stalls. Each stage runs a 4-cycle loop on a packet and holds
four packets at once, one in each cycle of the loop.

===== ====================================================================
Cycle Work
===== ====================================================================
c0    Shift the window by the offset, register the 64-byte lookahead
c1    Pick 8 key bytes, compact 32 key bits, pick the length field
c2    TCAM compare and first match, precompute every length candidate,
      window room and stack checks
c3    One-hot short action read, select the length, next offset, bounds,
      start the wide action read
c4-c6 Wide action data, Benes extraction, IPv4 verify, checksum state
===== ====================================================================

The loop closes through c3, so c3 does only a one-hot read, a select, a
constant add and one 10-bit add. Every match-independent term is computed
in c2. The wide action read returns at c4, which is the next stage's c0,
in time for its key at c1. Extraction runs beside the next stage and never
feeds back into the offset.

The window travels down each lane in flops. A packet's state in the lane
is its offset, state, key control, two stack counters, payload mark,
error code and flags, done flag and checksum state. Each stage's result
(slice, byte mask, 32 bytes, header-valid bit) travels with the packet to
the lane end, where ppu_phv merges them.

Configuration reaches the lanes only through maintenance slots. A slot is
an empty lane cycle that carries a copy of the staged entry in its window
field. Each table is written as the slot passes its point of use, so every
packet sees an entry wholly before or after a commit, and the single-port
wide action RAMs are never read and written in one cycle. The start entry
is captured into each packet's state at lane entry, and every stage keeps
its own copy of the stack limits.

Deparser
--------

Two header engines, one per return slot, each route the 512 PHV bytes
through a 512-port byte Benes network into a template image of 32 header
slots. The emit mask and slot lengths give prefix sums that drive an
order-preserving compaction into the new header region, and the checksum
rewrite runs on that region. The engines are non-stalling pipelines that
feed a header-record queue in RAM, and the return port is given credit only
for what the queue can hold. The checksum words are patched into a record
as it leaves the queue.

Each engine is split along its pipeline into three units that can each be
laid out alone, and every cut sits where the pipeline is registered anyway.
ppu_dprs_eng keeps its ports and its latency of 13 stages after the input
register, and holds only the three units and the slot fields that each of
them reads.

=================== ==============================================================
Unit                Contents
=================== ==============================================================
ppu_dprs_eng_tmpl   Input register, Benes columns into the template image, emit
                    flags and length bytes, the bank up to stage 4, the read of
                    the PTP correctionField or the INT fields from the image
ppu_dprs_eng_region Slot lengths and capacity, prefix sums, slot boundaries, the
                    compaction ppu_dprs_cmp
ppu_dprs_eng_csum   Control pipeline, checksum slot picks and positions, PTP
                    and INT slots, times and job, the checksum rewrite
                    ppu_csum_upd, the record
=================== ==============================================================

=================== =================== ==================================================
Interface           From, to            Signals (stage)
=================== =================== ==================================================
ppu_tmpl_if         template, region    emit flags and length bytes (1), bank (1, 2),
                                        no-program flag (3), template image (5)
ppu_tmpl_read_if    template, checksum  bank (2, 4), field positions (5, back to the
                                        template unit), field bytes (6), for the
                                        correctionField or the INT fields
ppu_region_if       region, checksum    emit flags (2), prefix sums, slot lengths, header
                                        length and error (4), region (8)
=================== =================== ==================================================

The prefix sums cross to the checksum unit cut to their low 10 bits, which
is all that a slot start (sum less length) needs, and a bound checker
asserts that they are the running sums of the lengths that cross with them.
Checksum kinds added later belong in ppu_dprs_eng_csum, next to the PTP
ones.

The realigner pairs each header record with its buffer packet by ID,
discards dropped packets, and builds up to four egress segments a beat
from up to six buffer segments a beat. Each beat is planned from
registered packet positions, and a two-beat skid buffer sits at the egress
so that the egress ready drives only the skid control. Every egress byte
picks either the header region or a funnel shifter over two adjacent buffer
segments, so a segment that holds the header and body boundary is built
correctly.

The buffer segments wait in a 32-entry segment store. Its write selects and
data are registered, and the store is written one cycle after the step that
places them, to keep the write enables off the planning path. The funnel
reads a segment no earlier than the third cycle after its step, so the extra
cycle is never seen.

The realigner core keeps flat ports for its unit testbench, its proof
harness and its gate-level wrapper. Inside, it holds only the unit
instances, the event counts and the egress port assignments, and its units
follow the stages of a beat:

==================== ==========================================================
Unit                 Contents
==================== ==========================================================
ppu_dprs_pair        Pairing by ID, job allocation, segment steps into the store
ppu_dprs_rlgn_store  Segment store and job table with their write stage, the
                     window reads and the reads at the plan register
ppu_dprs_rlgn_plan   Job window counts, plan positions and state, slot
                     assignment, plan register and release pointers
ppu_dprs_rlgn_output Funnels, header and body byte counts, funnel register, wire
                     offset of each time job, byte select, beat register with
                     the job word sums, skid buffer
==================== ==========================================================

The store does every read of its own arrays, so only the selected segments
and fields leave it. That keeps its ports to what one beat uses, not the
whole job table. The units are joined by interfaces with modports:

======================= ============== ==================================================
Interface               From, to       Signals
======================= ============== ==================================================
ppu_dprs_rlgn_fill_if   pairing, store Job allocation and fill, segment steps
ppu_dprs_rlgn_window_if store, plan    Head and release pointers from the plan, and the
                                       visible job count, write pointer and fields of
                                       the 2 x ``EGRESS_SEGS`` window jobs from the
                                       store. Pairing reads the write and release
                                       pointers.
ppu_dprs_rlgn_plan_if   plan, store,   Plan register, and the store segment pair, job
                        output         fields and header chunk read at each slot
ppu_dprs_rlgn_egress_if output, core   Egress beat out of the skid buffer, with the
                                       time job (``ptp_job_t``) and word sums
                                       (``job_sum_t``) of each SOP
======================= ============== ==================================================

The output unit drives ``advance``, the room in the skid buffer that moves
the plan register and everything behind it.

The realigner counts ``PKTS_OUT`` on every SOP segment the egress takes.
Its pairing stage counts ``MAU_MISMATCH``, and also ``DROPS`` and
``DP_ERR`` when a record that carries ``drop`` or a deparse error, or names
another bank than its buffer packet, meets that buffer packet, so a return
that resynchronisation discards counts as a mismatch alone.

Configuration banks
-------------------

The block holds two configuration banks, each a whole parse graph and a
whole deparse program, so software can load a new graph under traffic and
switch to it with one register write. We tag every packet with its bank
once, at dispatch, and let the tag travel with the packet to the egress.
No unit ever decides a packet's bank from its ID, because IDs in flight can
span more than half the ID space when the egress is held off.

- ppu_hq keeps its own copy of the active bank and toggles it on the switch
  request from ppu_cfg. Both lanes of a dispatch cycle take the same bank,
  which then rides in the lane cycle (``lane_in_t``) down every stage and
  into the PHV metadata.
- Each stage holds both banks of TCAM words, short actions and stack
  limits in flops, and ppu_parser holds both start entries. The lane's bank
  is registered at c1, so the TCAM word select at c2 starts at a flop. The
  match vectors leave c2 split by bank, which keeps the bank out of the
  short action read at c3. The wide action RAMs are 64 words deep with the
  bank as the top address bit, which fits the existing macros.
- Parity is computed for both banks every cycle. A packet's parity code
  comes only from its own bank's bad vectors, so a fault in the standby bank
  is reported and counted but reaches no packet.
- The header engines take the bank from each return's metadata.
- ppu_dprs_bank counts packets between lane entry and finish. At the switch
  it takes the unfinished count as the old bank's packets and counts them
  down. A discard at pairing can finish a new packet before an old kept one
  has left, so the switch also waits until the realigner has sent every
  kept copy of a last offer paired up to the last old buffer packet. The
  realigner counts these copies apart from the others, because a copy of
  an earlier offer finishes no packet and must not hold the end. While old
  buffer packets are left, a pairing cycle takes packets of one bank only,
  so those copies are all old and the end never waits for a new-bank
  packet held on the egress. This costs at most one pairing cycle a
  switch. The pairing stage keeps a second count, of old buffer packets
  not yet taken, which gives each buffer packet its bank. Only the
  smallest values of the counts reach the pairing decision, as
  thermometers picked by the number taken through a multiplexer alone.
  The full counts take the number taken a cycle later from a register, so
  their adders stay off the decision.
- Force-complete arms a discard of old buffer packets that find no record
  waiting. It starts 64 cycles after the request, when no old packet is
  left in the lanes.
- ppu_cfg refuses a second request, commits to the old bank and program
  writes while a switch is pending. A bound checker at the top level
  (ppu_bank_chk) tracks the bank of every lane entry and asserts that every
  PHV carries it and that no bank is written while a packet in flight
  holds it, live commits to the active bank aside.

PTP transparent clock
---------------------

The block is the timestamping point of a one-step IEEE 1588 transparent
clock. For each event message that match-action marks with the ``ptp``
bit, the deparser adds the residence time to the correctionField and
adjusts the one UDP checksum that covers it. We keep every term that does
not depend on time away from the egress, so the time-dependent work at the
port is one 64-bit add and a small checksum step.

- ppu_seg writes each frame's own receive time (``rx_ts`` of its SOP
  segment) into the metadata ``ts``, so frames that share a receive beat
  keep their own times. The ``ts`` input is now the egress time base alone.
- Each header engine finds the PTP slot (the first emitted slot of kind 9)
  by a static select over the slots of the program, reads the field from
  the template image, and forms ``base = c - I + PTP_DELAY``. It also picks
  the checksum word to adjust, the innermost L4 checksum that its rewrite
  step wrote ahead of the PTP slot, and forms the time-independent part
  ``sum(~C, ~M)`` of the RFC 1624 update. The results ride in the header
  record (``ptp_job_t``) with the byte time taken at return acceptance.
- The realigner carries the job to the segment where the packet starts,
  and where it forms a beat it adds the wire time of the bytes ahead of
  each SOP to ``base``, so four frames in one beat get four times. The
  multiply fills one cycle, so its product is held in a beat register of
  its own, and the add and the word sum of the new ``base`` follow that
  register ahead of the skid buffer. That register costs the deparser one
  cycle of latency.
- ppu_dprs_ptp is the egress register behind the skid buffer. It holds a
  patch unit for each segment and one held set for the packet that
  continues into the next beat. ``ts`` is registered at the port with its
  word sums. Every cycle it adds the registered ``ts`` to ``base`` and forms
  the checksum from the word sums of ``base`` and ``ts`` and the carry of
  that add, because 2^16 and 2^64 are both 1 modulo 0xFFFF. The values of
  the beat presented are summed a cycle ahead from the port register and
  registered, so the time add is off the path of a waiting beat. A beat
  that waits for ``tx_ready`` therefore carries the field for the cycle it
  is taken, which is the one exception to beat stability on ``tx``. A
  bound checker asserts that nothing else changes.

Only the innermost written checksum is adjusted. The outer UDP checksum of
a tunnel also covers the inner checksum word, whose change cancels the
field's modulo 0xFFFF, so adjusting both would break the outer one.

In-band telemetry
-----------------

The block writes the two INT-MD fields that only the egress can know, the
hop latency and the egress timestamp. The rest of an INT hop (the shim, the
metadata header, the other fields and the length updates) is ordinary
deparse program work. We carry an INT request in the same per-packet time
job as a PTP update, so the header engines, the realigner and the egress
register each keep one path, and the job's ``kind`` (``JOB_PTP`` or
``JOB_INT``) says which fields it writes. As for PTP, every term that does
not depend on the egress time is formed before the egress.

- Each header engine finds the latency slot (the first emitted slot of kind
  10) and the timestamp slot (the first emitted slot of kind 11) with the
  same static select as the PTP slot, and writes a field only when its slot
  is emitted at 4 or 8 bytes or more. It forms ``base``, which is
  ``TS_EGRESS_DELAY`` extended by its sign to 64 bits, and ``lat_base =
  PTP_DELAY - I`` modulo 2^64, with both settings taken when the return is
  accepted. It picks the checksum word by the PTP rule, ahead of the first
  written INT field, and forms ``csum_part = sum(~C, ~M)``, where ``M`` is
  the sum of the template's words of every field written. It also sets
  ``int_miss`` for the ``INT_MISSED`` count.
- The realigner's output unit adds the wire offset ``floor(B x byte_time /
  2^16)`` of the bytes ahead of each SOP to ``base`` and, for an INT job,
  to ``lat_base``, after its beat register, and then forms the job's word
  sums (``job_sum_t``). A PTP job takes the sum of all four words of
  ``base``, and an INT job the sum of words 3 to 1 of ``base`` and of words
  2 and 1 of ``lat_base``, which are the words that reach the fields.
- In the egress register each patch unit and the held set carry an 8-byte
  field (the correctionField or the egress timestamp) and a 4-byte field
  (the hop latency). Every cycle they add the registered ``ts`` to ``base``
  and to ``lat_base``. The timestamp is bits 63:16 of the first sum. The
  latency is bits 47:16 of the second, clamped to 0 when the sum is
  negative and to ``0xFFFFFFFF`` at 2^48 and above.
- The sum units of the egress register form the adjusted checksum from the
  word sums of the job and of ``ts``. Each add is split at bit 16, so a
  field's word sum comes from its operands' words above bit 16 and the
  carry out of the low column, and the dropped low word never enters it
  (design review I1). A clamped latency sums to zero in ones' complement.
  The clamp flags are formed ahead for each value of the carry into bit 48,
  and the carry picks one, which keeps the clamp off the long add.

A packet that asks for both PTP and INT gets the PTP update alone and
counts in ``INT_MISSED``. A UDP checksum of zero counts as not written on
IPv4 and IPv6 alike, so the enclosing written checksum takes the adjustment
(design review I2).

The register port holds ``TS_EGRESS_DELAY`` and passes it to the deparser
on ``ppu_dcfg_if`` next to ``PTP_DELAY``. ``ppu_evt_if`` brings the
``INT_MISSED`` events, up to four a beat, from the egress register to
counter 17.

Multicast copies
----------------

The match-action pipeline replicates a packet by returning one PHV for
each copy, and the deparser sends every kept copy as a packet of its own.
The body is written to the buffer once and read again for each copy, so
the buffer no longer runs ahead of the returns: it offers a packet only
when the deparser names it in a read command. The deparser names each
packet once, at the acceptance of the first return of its group, and the
buffer offers it as many times as the group has copies.

- The command unit ppu_dprs_cmd sits at the return port beside the header
  engines. It keeps the ID and count of its last read command and the
  number of returns accepted for it, sends a read command for each return
  with a newer ID (two a cycle, registered), and marks every return that
  can never meet an offer: one older than the last read command, and one
  beyond the count of its group. The mark rides in the header record
  (``nooffer``).
- The commands leave at acceptance, 13 engine stages ahead of the records,
  so the body normally reaches pairing before its record and the deparser
  latency and throughput keep their figures.
- Pairing takes ``pbr_last`` with each buffer packet. Copies share an ID,
  so they pair in order under the released ID rules, and a marked record
  is discarded at the head without waiting, which keeps stale returns from
  filling the record queue and holding ``rtn_ready`` low (design review M3).
  A packet finishes only at its last offer, for the bank count, the switch
  end and the core's finish events. The bank bookkeeping moved out of the
  pairing stage into a unit of its own, ppu_dprs_pair_bank, which counts
  packets by last offers and gives each group of a pairing cycle its bank.
  The core keeps a 64-entry ring, indexed by the kept-job count, of which
  copies came from a last offer, so that a copy finishes its packet at the
  egress take only when it is the last.
- The bank unit records the ID of the last window that enters the lanes on
  the old bank, up to the second cycle after the switch request, and asks
  for a release command naming it when a forced switch end takes effect
  (design review M4). The release moves the kept last ID forward, so a
  late old-bank return is marked.
- The buffer judges every command against its oldest unnamed packet with
  the pairing window, so IDs in flight beyond 2^15 cannot be misread
  (design review M1), and the deparser never names an ID twice (design
  review M2).

Storage
-------

================================ =============================== ================
What                             Size                            Kind
================================ =============================== ================
TCAM words and short actions     2 banks x 12 x 32 x 115 bits    flops, parity
Wide actions                     12 x 2 lanes x 64 x 709 bits    single-port RAM
Window delay line                2 lanes x 52 x 2,048 bits       flops
Lookahead and extraction pipes   2 lanes x 12 x about 4,700 bits flops
Stage results                    158,400 bits                    flops
Header queue                     16 x 2,146 bits                 flops
Deparse program                  2 banks x 6,144 bits            flops
Deparser image pipeline          2 engines x about 52,000 bits   flops
Header-record queue              18 x 8,931 bits                 1R1W RAM
Realigner jobs, records, store   about 135,000 bits              flops
================================ =============================== ================

The wide action arrays (45,376 bits each) and the header-record queue are
over the 4,096-bit limit for flops, so ppu_ram maps them to the PDK's
macros (72 fakeram7_64x256 and 141 fakeregfile_64x64). The realigner keeps
its job table in flops, because every cycle reads eight store segments and
four header regions from it.

A queue entry is the region of both engines (8,193 bits) and their two
record tails of 369 bits. INT grows the time job (``ptp_job_t``) from 136
to 214 bits with ``kind``, ``lat_base``, ``field_en``, ``lat_pos``,
``lat_en`` and ``int_miss``, which widens the tail RAM from 10 to 12
macros. The entry width and the macro count above are worked out from the
package types, not taken from synthesis.

Synthesis of the whole block at the slow corner (``make synth``) gave the
register bits below, 905,127 in all, before the store write stage of the
realigner, which adds about 3,300 register bits (six 512-bit data registers
and 192 select bits), and before the configuration banks. With the banks the
whole block has 956,703 register bits. The second bank of TCAM words and
short actions accounts for 44,160 of the increase (12 stages x 32 entries x
115 bits), and the match vectors split by bank for 3,072 more.

================================ ================
Unit                             Registers
================================ ================
Parse stages (both lanes)        384,548
Stage result delay lines         158,400
Parser lane entry and end        18,410
Realigner                        134,756
Header engines                   104,965
Header queue                     38,647
PHV assembly                     30,200
Receiver                         18,333
Deparse program                  12,324
Register port                    4,544
================================ ================

These figures predate INT. From the RTL, INT adds 71 register bits to the
register port (``TS_EGRESS_DELAY``, counter 17 and its event and clear
registers) and 78 bits to every time job that the header engines, the
realigner and the egress register hold.

Flow control
------------

Backpressure exists only on the PHV return, the packet buffer read and the
egress bus. The egress stalls the realigner, which stops taking header
records and buffer beats. The header-record FIFO then fills and the return
port drops its ready. Nothing upstream of the PHV output can stall.
