# Andesite-PPU

Andesite-PPU is a programmable packet parser and deparser for one 400 GbE
port group. It takes the 2,048-bit segmented MAC client bus, parses the
first 256 bytes of every packet in two 12-stage lanes into a 4,096-bit
packet header vector (PHV), and rebuilds each packet from the PHV returned
by the match-action pipeline and the packet held in an external buffer. One
333 MHz clock drives the whole block, with ASAP7 as the reference PDK.

This is release 1.6.1. A bank switch now ends when the copies of the old
bank's last offers have left, so a packet that finishes by the discard of
its last offer no longer holds the switch while a copy of one of its
earlier offers waits on the egress. The egress register sums the time
fields of the beat it presents a cycle ahead, which meets the clock with
ideal clocks again. Release 1.6 added multicast copies. The match-action pipeline
can return up to 16 PHVs for one packet, one for each copy, each with its
own edits, and the deparser sends every kept copy as a packet of its own,
its header region rebuilt from its own return and its body read again from
the packet buffer. The buffer now offers a packet only when the deparser
names it on a new command port, and marks each packet's last offer. The
metadata grows by four bits (`copies`, 363 bits a slot). Every feature of
the requirements is built and runs at the top level. The known issues list
what is still open.

```
 rx bus, rx_ts ──► ppu_seg ──► ppu_hq ──► lane 0: stage 0 … stage 11 ──► ppu_phv ──► PHV out (2 slots)
   │                 │                    lane 1: stage 0 … stage 11 ──┘
   │                 └──► packet buffer write
   │
 PHV return (2 slots) ──► ppu_dprs ◄── packet buffer read (6 segments, last offer)
                            │  └──► packet buffer commands (read, release)
                  ts ──►    └──► ppu_dprs_ptp ──► egress bus (4 segments)
 AXI4-Lite ──► ppu_cfg ──► maintenance slots, bank switch, PTP and INT registers, counters, irq
```

## Features

- Segmented receive bus of four 64-byte segments, up to four packet starts
  a beat, idle beats inside packets, bus faults counted with a defined
  outcome each, receive errors carried to the egress, and a receive time
  for each frame.
- 16-window header queue feeding two lockstep lanes, two packets a cycle.
- Twelve stages a lane with a fixed 4-cycle loop: 256-byte barrel shifter,
  key picks and a 64-bit inverse butterfly, 32 shared TCAM entries a stage
  with first-match priority and parity, length modes with round-up, VLAN and
  MPLS stack counters, window bounds, payload mark, 64-byte Benes field
  extraction into 16 PHV slices, IPv4 verify and checksum state for four
  roles.
- PHV of 64 8-bit, 96 16-bit and 64 32-bit containers with metadata
  (ID, port, receive time, window length, error code, flags and stop stage,
  header-valid bits, payload offset, checksum state, egress port, drop,
  configuration bank, PTP update and INT requests, copies).
- Deparser with two header engines (512-port Benes into a template image,
  emit mask, compaction, checksum rewrite), a realigner that builds four
  egress segments a beat from six buffer segments a beat, padding to 60
  bytes, and pairing by ID with resynchronisation.
- Two configuration banks, each a whole parse graph (TCAM words, short and
  wide actions, start entry, stack limits) and a deparse program. A packet
  is parsed and deparsed wholly by the bank that was active when it entered
  the lanes. A switch costs no slot, stall or window, ends when the old
  bank's last packet has finished, counted without packet IDs, and can be
  forced to end when a return was lost. Parity of both banks is checked
  all the time, and a packet takes the code only from its own bank.
- One-step IEEE 1588 transparent clock. For each PTP event message that
  match-action marks, the deparser adds the residence time to the
  correctionField and adjusts the one UDP checksum that covers it (the
  innermost one the rewrite wrote), at line rate and without a stall. Each
  frame has its own receive time, and its egress time is taken at the take
  of its SOP beat on the egress bus, with the wire time of the bytes ahead
  of it in that beat, so four frames in one beat get four times. A beat
  that waits for `tx_ready` keeps its field current.
- In-band telemetry (INT-MD, version 2.1, embedded data) as a source or a
  transit hop, over UDP or TCP on IPv4 and IPv6, also inside VXLAN or
  GENEVE. Match-action places the hop's metadata with the deparser's
  insertion and compaction, and marks the hop latency and egress timestamp
  slots with deparse checksum kinds of their own. At the take of the SOP
  beat the deparser writes the hop latency (residence time in nanoseconds,
  clamped to 32 bits) and the egress timestamp (the take time plus
  `TS_EGRESS_DELAY`), and adjusts the one L4 checksum that covers them. A
  beat that waits for `tx_ready` keeps both fields current.
- Multicast copies: up to 16 copies of a packet, each with its own egress
  port, edits, drop, PTP and INT job, with the body written to the buffer
  once and read again for each copy. The deparser sends one read command for
  each packet it names, marks returns that can never meet an offer so that
  they never wait at pairing, and sends a release command when a forced
  bank switch end takes effect. Copies add no deparser latency and keep
  the egress at 400 Gb/s.
- AXI4-Lite register port with staged, atomic commits and readback through
  maintenance slots, 18 counters, parity status, the PTP delay and byte
  time, the INT egress delay, and a level interrupt. The C register header is `sw/ppu_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog design, `ppu.f` lists the whole block, the `*_chk.f` lists add the bound checkers |
| `dv/` | Unit testbenches, the top-level testbench, the reference model and table loader (`dv/lib`), the scapy packet generator (`dv/gen`), formal harnesses (`dv/formal`), mutants (`dv/mutants`), gate-level benches (`dv/gates`) |
| `doc/` | `interface.rst` (ports, formats, registers, rules), `architecture.rst`, `design_review.rst` |
| `syn/` | Timing constraints, per-unit synthesis lists, the layout configuration (`syn/pnr`) |
| `sw/` | C register header |
| `tools/` | Tool commands, the synthesis script and their versions (`tools/README.rst`) |

## Running

Test command: `make lint test elab coverage formal mutants`

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/ppu.f`, then on the simulation build with every checker list, waivers with reasons in `rtl/lint.vlt` |
| `make test` | The CI seeds of `dv/tests.list` under the simulator (`ci=` of each line: the unit tests, the 11-stage pair, `top_smoke`, `bank_switch_mix`, `top_ptp_hold` and `top_int_hold`), closing with `N passed, M failed`, after the self-tests of the INT egress stack check (`dv/gen/check_int.py`) and the multicast copy check (`dv/gen/check_mc.py`). A test can set a top parameter (`param=STAGES=11`), and each parameter set gets a model build of its own |
| `make regress` | Every test that CI runs on fewer seeds than listed, or not at all, on all its seeds under the simulator, through the same runner (not part of CI, run before a release) |
| `make elab` | Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | Line and branch coverage of `rtl/` and the test plan's cover points, from one seed of 68 top-level tests under Verilator (`dv/coverage.mk`, exclusions in `dv/coverage_exclude.txt`). Each run is judged as a test too, and these are the CI runs of the tests marked `ci=coverage` |
| `make formal` | SymbiYosys proofs of the header queue, the register port's AXI4-Lite side, the realigner core at two sizes, the deparser pairing with copies, the bank of each packet and across the ID wrap at small sizes, the packet buffer command unit, and the PTP and INT checksum shortcuts over all inputs, and a structural check of the register port (`dv/formal`) |
| `make mutants` | The 73 RTL mutants of `dv/mutants/mutants.tsv`, each in a copy of the tree against its named test |
| `make load` | The 20,000-packet throughput runs and the long bank runs of `dv/top/load.list` (not part of CI) |
| `make synth` | Synthesis of the whole block at the slow corner (not part of CI) |
| `make synth-unit UNIT=name` | Synthesis of one unit at the slow corner (not part of CI) |
| `make pnr`, `make pnr-unit UNIT=name` | Synthesis, layout at the WC and BC corners and equivalence of each unit of `syn/pnr/units.mk`, read by `syn/pnr/check_reports.py` (not part of CI) |
| `make gates` | The synthesized netlist in the simulator: the smoke test and reset from an unknown state (not part of CI) |
| `make gates-units` | The synthesized realigner core and header unit in their unit testbenches from an unknown state (not part of CI) |
| `make eq-unit UNIT=name` | Synthesis of one unit and its equivalence with the RTL (not part of CI) |

`.ci/run` installs what the checks need, runs each goal of the test command
above in turn and prints the time of each. Every runner takes its job count
from the cores it may use. Tools and versions are listed in
`tools/README.rst`.

### Where each test runs

CI runs each test once. Unit tests and a few top-level tests run under the
simulator in `make test`, and the other top-level tests run under Verilator
in `make coverage`, where each run counts as a test. `make regress` runs
the remaining seeds, the two 20,000-packet line-rate runs, the multicast ID wrap run and the M1 run, and
`make load` the long runs of `dv/top/load.list`. No test runs nowhere.

| Test | CI | Seeds in `make regress` |
| --- | --- | --- |
| `benes` | `make test`, seed 1 | 1 to 3 |
| `xtr` | `make test`, seed 1 | 1 to 3 |
| `csum_parse` | `make test`, seed 1 | 1 to 3 |
| `phv` | `make test`, seed 1 | 1 to 3 |
| `seg_hq` | `make test`, seed 1 | 1 to 4 |
| `cfg` | `make test`, seed 1 | 1 to 5 |
| `cfg_stages` | `make test`, seed 1 | 1 to 3 |
| `rlgn` | `make test`, seed 1 | 1 to 4 |
| `rlgn_randinit` | `make test`, seed 5 | 5, 6 |
| `rlgn_switch_discard` | `make test`, seed 1 | 1 |
| `model_selftest` | `make test`, seed 1 | 1 to 3 |
| `lane` | `make test`, seed 1 | 1, 2 |
| `lane4` | `make test`, seed 1 | 1 to 3 |
| `top_smoke` | `make test` and `make coverage`, seed 1 | 1, 2 |
| `top_smoke_s11` | `make test`, seed 1 | 1, 2 |
| `top_line64` | not in CI | 1 |
| `top_mix` | not in CI | 1, 2 |
| `top_edit` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_cfg` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_reset` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_errors` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_errors_s11` | `make test`, seed 1 | 1, 2 |
| `dprs_hdr` | `make test`, seed 1 | 1 to 3 |
| `top_edit_tunnel` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_ingress` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_corner` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_errors_bounds` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_uniform_short` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_insert_small` | `make coverage` (Verilator), seed 1 | 1 |
| `top_insert_uniform` | `make coverage` (Verilator), seed 1 | 1 |
| `top_remove_small` | `make coverage` (Verilator), seed 1 | 1 |
| `top_remove_uniform` | `make coverage` (Verilator), seed 1 | 1 |
| `top_dp_latency` | `make coverage` (Verilator), seed 1 | 1 |
| `top_mismatch` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_collide_parity_short` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_collide_parity_wide` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_collide_drop` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_collide_wait` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_collide_regs` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_collide_bank` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_collide_parity_prio` | `make coverage` (Verilator), seed 1 | - |
| `top_soak` | `make coverage` (Verilator), seed 1 | 1 to 3 |
| `bank_switch_line64` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `bank_switch_mix` | `make test`, seed 1 | 1, 2 |
| `bank_load_line64` | `make coverage` (Verilator), seed 1 | 1 |
| `bank_c1_short` | `make coverage` (Verilator), seed 1 | 1 |
| `bank_c2` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `bank_c3` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `bank_hq` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `bank_returns` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `bank_regs` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `bank_reset` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `bank_switch_end` | `make coverage` (Verilator), seed 1 | 1 |
| `bank_switch_discard` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `bank_switch_discard_s11` | not in CI | 1 |
| `bank_force_engines` | `make coverage` (Verilator), seed 1 | 1 to 4 |
| `bank_force_engines_s11` | not in CI | 1 |
| `top_ptp_mix` | `make coverage` (Verilator), seed 1 | 1 |
| `top_ptp_hold` | `make test` and `make coverage`, seed 1 | - |
| `top_ptp_beat` | `make coverage` (Verilator), seed 1 | 1 |
| `top_ptp_rate` | `make coverage` (Verilator), seed 1 | 1 |
| `top_ptp_latency` | `make coverage` (Verilator), seed 1 | 1 |
| `top_ptp_regs` | `make coverage` (Verilator), seed 1 | 1 |
| `top_ptp_reset` | `make coverage` (Verilator), seed 1 | 1 |
| `top_ptp_edit` | `make coverage` (Verilator), seed 1 | 1 |
| `top_ptp_arith` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_int_mix` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_int_i2` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_int_bitmap` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_int_edit` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_int_hold` | `make test` and `make coverage`, seed 1 | 1, 2 |
| `top_int_beat` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_int_rate` | `make coverage` (Verilator), seed 1 | 1 |
| `top_int_latency` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_int_regs` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_int_arith` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_mix` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_rate` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_latency` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_wrap` | not in CI | 1 |
| `top_mc_time` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_ptp` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_malformed` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_bank` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_reset` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_m1` | not in CI | 1 |
| `top_mc_m2` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_m3` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_m4` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_scapy` | `make coverage` (Verilator), seed 1 | 1, 2 |
| `top_mc_scapy_tunnel` | `make coverage` (Verilator), seed 1 | 1, 2 |


## Measured results

The simulation figures are printed by the tests named. The synthesis
figures are from the synthesis tool's own timing before placement, with the
constraints in `syn/ppu.sdc`. `make regress`, `make load`, `make synth`,
`make gates`, `make gates-units`, `make eq-unit`, `make pnr-unit` and
`make formal-long` run by hand and are not part of CI. Figures of release
1.6 were taken on 2026-12-22. The figures of release 1.6.1 were taken on
2026-12-23 on its own RTL: `make synth`, `make gates`, `make gates-units`,
the layout of the bank unit and the equivalence of the realigner core,
and the runs of `make regress` and `make load` that the rows below cite.
Rows that name an earlier release
are from tests that were not run again on this one. The layout runs are listed with their
dates and RTL under Layout below.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Lane entry to PHV valid | one constant, at most 56 cycles | 55 cycles on every packet and error path, unchanged by the banks and the PTP update | `make test` (`top_smoke`, `lane`), `make coverage` (`top_errors`, `bank_*`, `top_ptp_*`) |
| Receive SOP beat to PHV valid at line rate | at most 72 cycles | 60 to 62 cycles with 64-byte frames, in the mix and in the uniform mix (2026-12-23, release 1.6.1), at most 67 in the other tests; 60 to 61 with a PTP update in every segment | `make regress` (`top_line64`, `top_mix`), `make load` (`top_uniform`, `top_ptp_rate_load`) |
| Header queue overflow, 20,000 64-byte frames at 595.2 Mpps | 0, every PHV delivered | 0, 20,000 PHVs, bus to PHV 60 to 62 cycles, lane latency 55 cycles (2026-12-23, release 1.6.1) | `make regress` (`top_line64`) |
| Header queue overflow, 20,000-packet mix at 400 Gb/s, 90% 64-byte frames | 0, every PHV delivered | 0, 20,000 PHVs on seeds 1 and 2, bus to PHV 60 to 62 cycles (2026-12-23, release 1.6.1) | `make regress` (`top_mix`) |
| Header queue overflow, 20,000 frames drawn uniformly from 64 to 9,216 bytes at 400 Gb/s | 0, every PHV delivered | 0, 20,000 PHVs on seeds 1 and 2, every packet out once, in order, bodies unchanged, bus to PHV 60 to 62 cycles (2026-12-23, release 1.6.1), lane latency 55 cycles | `make load` (`top_uniform`) |
| Return accepted to first egress segment | at most 32 cycles | 25 to 27 cycles over 300 isolated packets (no edit, 64 bytes inserted, 64 removed, largest header region), one more than release 1.3 for the beat register (release 1.4 figure); 25 cycles with PTP updates (release 1.4 figure); 25 cycles with INT fields over 60 isolated INT packets, so the feature adds none | `make coverage` (`top_dp_latency`, `top_ptp_latency`, `top_int_latency`) |
| Deparser throughput, egress ready paced at 400 Gb/s, 1 to 64 bytes inserted in every packet | the throughput rule of the specification | no short run, 1.000 of 400 Gb/s over the owed cycles, small-frame and uniform mix | `make load` (`top_insert_small_load`, `top_insert_uniform_load`) |
| Deparser throughput, 1 to 64 bytes removed from every packet | the throughput rule of the specification | no short run, 0.985 to 1.001 of 400 Gb/s over the owed cycles on seeds 1 and 2 | `make load` (`top_remove_small_load`, `top_remove_uniform_load`) |
| tshark re-dissection of the egress with checksum validation | clean | clean on every top-level run that edits, and the correctionField of every updated PTP frame equal to the model's | `make test`, `make coverage`, `make load` |
| PTP correctionField and checksum against the model, the P1 packets of the design review (inner checksum adjusted, and the outer one when the inner UDP checksum is zero) | equal, tshark clean | equal on every updated frame, both P1 cases | `make coverage` (`top_ptp_mix`) |
| PTP stamping at the take: `tx_ready` held 0, 1, 2, 3 and 3,000 cycles on a Sync's SOP beat, field partly in a later beat, checksum word in the SOP beat, an IPv6 UDP result of 0x0000 | field and checksum as the rule gives for the take cycle, every held cycle, nothing else changes | as stated, checked in every held cycle | `make test` (`top_ptp_hold`) |
| Four Syncs in one receive beat and in one egress beat, every order of receive times | four times | all 24 orders seen, beats with four updated SOPs | `make coverage` (`top_ptp_beat`) |
| 400 Gb/s with a PTP update in every segment, 20,000 packets, egress paced at 400 Gb/s | the throughput rule of the specification | no short run, 1.001 of 400 Gb/s over 11,584 owed cycles, 20,000 updates equal to the model, SOPs in segments 0 to 3 about 5,000 each | `make load` (`top_ptp_rate_load`), short form `make coverage` (`top_ptp_rate`) |
| PTP registers, `ts` wrap, negative delay, writes under traffic, resets of five cycles and of one cycle with a PTP frame waiting and a register read in the first cycle after each, `ptp` with no or a short slot, with drop and with a deparse error, bank switch between programs with and without a PTP slot | the outcomes of the specification | as specified, `PTP_MISSED` counted | `make coverage` (`top_ptp_regs`, `top_ptp_reset`, `top_ptp_edit`) |
| Line coverage of `rtl/` | 90% | 98.7% (1,344 of 1,362 Verilator line points over 68 runs, 2026-12-23, release 1.6.1; bound checkers, RAM models and 3 listed exclusions left out) | `make coverage` |
| Branch coverage of `rtl/` | 90% | 93.4% (1,483 of 1,588). The unit benches left the coverage set to save CI time, and release 1.1's 96.7% included them | `make coverage` |
| Test plan cover points | every one hit | 174 of 174 hit (2026-12-23, release 1.6.1), among them the switch end with an earlier offer's copy held on the egress, the 23 multicast cases (groups of 1, 2 and 16, two commands in a cycle, a group split across return cycles, `pbr_last` with the egress held, releases at force-complete), the bank, PTP and INT cases, the 38 PTP and 18 INT arithmetic corners and the 8 parity meetings | `make coverage` |
| PTP correction arithmetic corners: the carry of the wire-time add into the field's upper words, the field's word sum at multiples of 0xFFFF, the checksum word at 0x0000 and 0xFFFF on IPv4 and IPv6 UDP | equal to the model, every corner reached | equal on every updated frame, tshark clean, all 38 corners reached on seeds 1 and 2 under both simulators | `make coverage` (`top_ptp_arith`), `make regress` (seed 2) |
| INT hop latency, egress timestamp and checksum against the model: transit and source hops over UDP and TCP, IPv4 and IPv6, plain and in VXLAN and GENEVE, with 0 to 4 earlier hops | equal, the stack as INT-MD gives it, tshark clean | equal on every written field, outer and inner checksums adjusted; the egress stacks dissected with the project's INT layers show this hop on top, earlier hops unchanged and lengths and hop counts right, on seeds 1 and 2 | `make coverage` (`top_int_mix`), `make regress` (seed 2) |
| The I2 packet of the design review (VXLAN over IPv6 with a non-zero outer UDP checksum, inner IPv6 UDP checksum zero, transit hop asking for the hop latency) | the outer checksum adjusted, fields equal to the model, tshark clean | as stated, for the latency, the timestamp and both | `make coverage` (`top_int_i2`) |
| Every instruction bitmap bit alone and all ten (52 bytes of hop metadata), remaining hop count 0 and 1, source and transit | the stack of INT-MD, fields equal to the model | as stated, E bit set and nothing inserted at a remaining hop count of 0 | `make coverage` (`top_int_bitmap`) |
| INT arithmetic corners of design review I1: low word of R at 0xFF00 or more, low column carries 0 and 1 of both adds, saturation, negative R, R at 2^48 - 1 and 2^48, word sums at multiples of 0xFFFF, `ts` across its wrap, a UDP result of 0x0000 on IPv4 and IPv6, the review's own case (R = 0x0C358000 over TCP) | equal to the model, every corner reached | all 18 corners reached on seeds 1 and 2 under the simulator and seed 1 under Verilator, tshark clean. A copy of the RTL whose latency word sum keeps the dropped low word, the review's fault, fails this test and `top_int_mix` | `make coverage` (`top_int_arith`), `make regress` (seed 2) |
| INT stamping at the take: `tx_ready` held 0, 1, 2, 3 and over 1,000 cycles on an INT SOP beat, fields partly in a later beat | both fields and the checksum as the rule gives for the take cycle, nothing else changes | as stated, checked in every held cycle, with the hold checker on | `make test` (`top_int_hold`) |
| Four INT frames in one receive beat and one egress beat, every order of receive times | four times | all 24 orders seen, 15 egress beats with four INT SOPs | `make coverage` (`top_int_beat`) |
| `TS_EGRESS_DELAY` and `PTP_DELAY` written under INT traffic, resets of five cycles and of one cycle with INT frames waiting, an access in the first cycle after each; `int_md` with no slot, with a short slot, with `ptp`, with drop and with a deparse error, and a bank switch between programs with and without INT slots | the outcomes of the specification, `INT_MISSED` as the model counts it | as specified | `make coverage` (`top_int_regs`, `top_int_edit`) |
| 400 Gb/s on the egress with an INT insert of 4 to 64 bytes in every packet, 20,000 packets, egress paced at 400 Gb/s | the throughput rule of the specification | no short run, 1.0000 of 400 Gb/s over 14,803 owed cycles, 11,680 frames given INT fields, tshark clean (again on 2026-12-23, release 1.6.1) | `make load` (`top_int_rate_load`), short form `make coverage` (`top_int_rate`) |
| Multicast mix at line rate: unicast between groups, groups of 1 to 16 copies, 64- to 9,216-byte packets, per-copy ports, VLAN push and pop, MAC rewrites, inserts, removals and drops | every kept copy once, in (ID, return) order, header from its own return, body unchanged, counters per copy | 878 of 878 kept copies on seed 1 (160 groups, all sizes 1 to 16), 98 dropped, nothing else out, counters as the model gives, on seeds 1 and 2 under both simulators | `make coverage` (`top_mc_mix`), `make regress` (seed 2) |
| Multicast copies built independently with scapy from each input and its group plan, plain, tagged and QinQ frames, IPv4 and IPv6, TCP and UDP, VXLAN decapsulated and encapsulated on some copies | every copy equal byte for byte, once, in order, tshark clean | equal on seeds 1 and 2 of both sets (211 and 217 copies on seed 1, groups of 1, 2 and 16 present), IPv4, TCP and UDP checksums validated by tshark on every copy | `make coverage` (`top_mc_scapy`, `top_mc_scapy_tunnel`) |
| Deparser latency of copies: first copy of a group, later copies, a copy after a jumbo copy | at most 32 cycles | 25 to 26 cycles over 68 isolated copies on seed 1 (38 first copies, 30 later, 10 after a jumbo copy), so copies add none | `make coverage` (`top_mc_latency`) |
| Owed-cycle throughput with groups of up to 16 copies, inserts and removals of up to 64 bytes a copy, the buffer at its latest offers | the throughput rule of the specification | no short run, 1.0000 of 400 Gb/s over 30,673 owed cycles (150 groups, 1,018 copies) on seed 1; the 20,000-packet form: no short run, 1.0000 of 400 Gb/s over 4,454,617 and 4,430,080 owed cycles, 138,274 and 138,675 copies sent of as many expected, on seeds 1 and 2 (2026-12-23, release 1.6.1) | `make coverage` (`top_mc_rate`), `make load` (`top_mc_rate_load`) |
| PTP and INT jobs on copies, copies of one packet with and without a job | each copy stamped at its own take, fields equal to the model | 428 PTP copies of 756 and 19 INT copies of 93 on seed 1, packets with two or more stamped copies in both | `make coverage` (`top_mc_ptp`, `top_mc_time`) |
| Malformed groups (fewer returns than the count, more, a group split by another ID, a lost group at the end, an order break) | marks, discards and counters as specified, every kept copy out | 30 returns marked and discarded, 31 offers discarded, 712 of 712 kept copies on seed 1, `MAU_MISMATCH`, `PKTS_OUT` and `DROPS` as the model gives | `make coverage` (`top_mc_malformed`) |
| Bank switch with a group half returned, force-complete with a group half returned and with old-bank packets lacking returns, a one-cycle reset in a group, a return offered in the first cycle after a seven-cycle reset | the switch end, release and counters as specified; the stray return taken in the second cycle after reset and its read command sent in the third | switch requested with 4 of 8 copies in, two releases, each naming the old bank's last window within 8 cycles of the force taking effect; `rtn_ready` and `pbr_ready` low and no command in the first cycle after reset, the stray return taken in the second cycle and its read command (ID and count) in the third, on seeds 1 and 2 | `make coverage` (`top_mc_bank`, `top_mc_reset`) |
| M1 to M4 of the design review | see `doc/design_review.rst` | M1: egress held over 33,734 unfinished packets with groups and lost returns, every copy once in order, `MAU_MISMATCH` equal to the 356 lost returns (simulator, seed 1); M2: 36 order breaks marked, no ID named twice, three switches after; M3: 129 late and extra returns marked and discarded, traffic flowing after; M4: the 4 windows entering in the two cycles after the request released, and an early force-complete leaving the returned group whole | `make regress` (`top_mc_m1`), `make coverage` (`top_mc_m2`, `top_mc_m3`, `top_mc_m4`) |
| ID wrap at 2^16 with groups in flight | every copy once, in order | 70,000 packets, passes on seed 1 under both simulators | `make regress` (`top_mc_wrap`) |
| `PARITY_INFO` when detections meet in one cycle: wide-action reads of both lanes in one stage, of two and three stages, four reads in one cycle, and a commit that makes a TCAM word and a short action bad in either bank | the detection the specification keeps, every detection counted | as specified in nine phases and two commits, each meeting seen by a cover point | `make coverage` (`top_collide_parity_prio`) |
| Bank switches back and forth under 64-byte line rate and under the uniform mix | header queue overflow 0, every PHV delivered, every packet once and in order, lane latency unchanged, tshark clean | as stated on seeds 1 and 2, every PHV and egress packet checked against the bank of its lane entry | `make coverage` (`bank_switch_line64`), `make test` (`bank_switch_mix`) |
| Whole standby bank loaded under 64-byte line rate, then switched | as above | as above | `make coverage` (`bank_load_line64`) |
| C1 of the design review: egress held 30,000 cycles at 64-byte line rate, switch at cycle 29,000, then 40,000 packets | every packet checked against its own bank, old-bank writes refused until the last old packet finished | switch requested 29,008 cycles into the hold with 51,797 old-bank packets unfinished, ended by cycle 70,540, 130 old-bank writes refused while pending and 2 taken after the end, 140,994 packets each checked against the bank of its lane entry, lane latency 55 cycles (again on 2026-12-23, release 1.6.1) | `make load` (`bank_c1`) |
| C1 in a shorter form: egress held 24,000 cycles, switch at cycle 23,000, then 5,000 packets | as above, with more than 2^15 old packets in flight and the IDs wrapping while the switch is pending | 41,083 old-bank packets in flight at the request, 105 old-bank writes refused while pending and 2 taken after the end, lane latency 55 cycles over 85,588 packets, header queue overflow 0 | `make coverage` (`bank_c1_short`) |
| C2: last old return lost and traffic stopped | switch held pending, force-complete ends it and counts the mismatch, new-bank traffic correct after | pending held with traffic stopped, force-complete taken and the switch ended, the discard counted in `MAU_MISMATCH`, new-bank traffic correct after, and switches with no traffic after them ended, on seeds 1 and 2 | `make coverage` (`bank_c2`) |
| Force-complete taking effect while old-bank returns are in the header engines: 16 scenes a run at line rate, request and force times swept, tails with lost returns and with groups of 2 to 4 copies | every copy that leaves right and in order, each discarded offer and return counted once in `MAU_MISMATCH`, the switch end as specified, no assertion | as stated on seeds 1 to 6 and the 11-stage build's seed 1 under the simulator, and seeds 1 and 2 under Verilator, with every assertion on: about 245 copies a run open to either outcome, 6 to 10 of them discarded, 722 to 726 copies sent | `make coverage` (`bank_force_engines`), `make regress` (seeds 1 to 4, `bank_force_engines_s11`) |
| C3: bad TCAM word in bank 0 above the match, switch under 64-byte traffic | every bank-0 PHV with the parity code, no bank-1 PHV | 262 of 262 bank-0 PHVs with the code, none of bank 1, PARITY_INFO names bank 0 | `make coverage` (`bank_c3`) |
| Bank edges (queue discards at the switch, returns naming the wrong bank, drops and deparse errors on both sides, live commit while pending, readback of both banks, refused requests, resets of seven cycles and of one cycle while a switch is pending, a register read in the first cycle after each) | the outcomes of the specification | as specified | `make coverage` (`bank_hq`, `bank_returns`, `bank_regs`, `bank_reset`), `make load` (`bank_wrap`) |
| End of a switch with the last old-bank packet paired together with two new-bank packets and the egress held on them | within 64 cycles of the last old finish | 5 cycles after the last old packet's last segment (release 1.1's RTL: 413 cycles) | `make coverage` (`bank_switch_end`) |
| End of a switch whose last old-bank packet finishes by the discard of its last offer while a copy of an earlier offer waits on the held egress: resynchronisation discards and force-complete, groups of 2 and 4 offers with 1 to 3 returns, 18 scenes a run | `STATUS` bit 2 low and `IRQ_STATUS` bit 6 set within 64 cycles of the discard, judged from the rise of `irq` with only the mismatch interrupt enabled, or from `MAU_MISMATCH` when several offers are discarded | `STATUS` bit 2 read low 3 to 5 cycles after the latest discard the ports show, in all 18 scenes on seed 1 (2026-12-23, release 1.6.1), with the earlier copy still held. On release 1.6's RTL the switch stayed pending until the copy left (`STATUS` 0x1C 66 cycles after `irq` rose) | `make coverage` (`bank_switch_discard`), `make regress` (seed 2, `bank_switch_discard_s11`) |
| RTL mutants, 30 drawn in release 1.0, 10 drawn from the lines the banks changed, 10 from the lines the PTP feature changed, 10 from the lines in-band telemetry changed, 10 from the lines multicast copies changed and 5 from the lines the switch end change of release 1.6.1 changed, half of each draw in control logic | every one killed, proved equivalent or waived (at most two) | 73 in the table: 65 killed, 6 proved equivalent and 2 waived. The switch end draw (m71 to m75) has control rows only, because none of its changed data lines fits an operator, and all five are killed by bound checkers (`a_finals_sent`, `a_end_at_zero`, `a_finish_once_at_last`, `a_finals_sent_taken`, `a_end_bound`). m62 is proved equivalent by a miter that cuts out the realigner core and the egress register and proves the core's final-on-valid rule in the same task, and m64 and m68 by miters with stated invariants (`dv/mutants/equiv`). Of the multicast draw (m61 to m70), seven are killed by the realigner and header unit benches and their checkers (m63 by a bench phase added for it) | `make mutants` |
| Whole block at 333 MHz, ASAP7 slow corner | 3.0 ns met with ideal clocks, and by the layout estimate with 150 ps to spare | met with ideal clocks by +86.0 ps (TNS 0), the worst path from the egress register's registered `ts` into its checksum (`u_ptp.csum_now`), and by the layout estimate with +387 ps, the worst path there in header engine 0's checksum unit (2026-12-23, release 1.6.1). Release 1.6: -10.3 ps (TNS -30.3 ps) and +405 ps. The RTL before the switch end change gave +144.9 and +449 ps on the same paths (see the known issues). Synthesis aims at 0.90 of the period (see `tools/README.rst`) | `make synth` |
| Stage loop paths (c0 shift, c2 match with the bank select, c3 next offset) | 3.0 ns met | +807.3, +906.9 and +746.6 ps; the header engines +144.5 ps, the parser's checksum terms +401.5 ps (2026-12-23, release 1.6.1; release 1.6: +840.2, +1038.2 and +825.9 ps, header engine checksum terms +228.6 ps) | `make synth` |
| Size | none | 4,548,420 cells, 977,520 registers, 801,382 um2 including the RAM macros (2026-12-23, release 1.6.1), against release 1.6's 4,504,105 cells, 976,941 registers and 798,622 um2. Peak memory of the run 14.4 GB, 1,136 CPU s by the synthesis log, 10.5 minutes | `make synth` |
| Control outputs after reset from an unknown state | every one known | every valid and ready, the AXI response valids and codes, `pbc_valid` and `irq` known on each of the 300 cycles after an 8-cycle reset, with every input of the top driven and checked known, and a register read and a write offered in the first cycle, on the RTL and on the 12-stage netlist of `make synth` above (2026-12-23, release 1.6.1). A copy of the RTL whose `pbc_valid` has no reset fails the RTL run, and a netlist copy whose `pbc_valid` flops hold their own value fails the netlist run | `make gates-reset-rtl`, `make gates-reset` |
| Gate-level smoke test, 12 stages | passes | passes on seeds 1 and 2 with the netlist of `make synth` above (2026-12-23, release 1.6.1), 120 packets each with a bank switch, every PHV, read command and egress packet equal to the model, lane latency 55 cycles, deparser latency 25 cycles, no unknown handshake or field of a valid segment. 115 to 117 s and 8.9 to 9.0 GB a seed | `make gates-smoke` |
| Realigner core and header unit netlists from an unknown state | pass | pass in their unit testbenches on seeds 1 and 2: the realigner core on release 1.6.1 (2026-12-23, 882,704 cells at the synthesis aim of 0.90, `finals_made` and `finals_sent` known on every cycle), the header unit on release 1.6's RTL (2026-12-21, 1,003,856 cells), with no unknown value on a handshake or valid field, the realigner reaching a single record at the first allocation with the buffer packet before and after it | `make gates-units` |
| Register commit or readback naming a stage that is not built, 4-stage build | SLVERR and no slot | SLVERR and no slot for stages 4 to 15 on every table but the start entry | `make test` (`cfg_stages`) |
| Whole block at 11 stages, the fewest the fixed parse graph allows | passes | passes on seed 1 in CI (release 1.1: seeds 1 and 2 under both simulators), lane entry to PHV valid 51 cycles | `make test` (`top_smoke_s11`, `top_errors_s11`), `make regress` (seed 2) |
| Soak with every stress at once (sizes 64 to 9,216 bytes, packet sets, receive errors, bus faults, egress ready dropped, match-action delays and edits, register reads, deparse bank switches, one or two resets, one of them a single cycle) | no data corruption or hang | none on seeds 1 to 3 on this release. Release 1.1: none on seeds 1 to 8 (1,500 packets each), and before its last deparser changes none on seeds 9 to 16, on 20,000 packets (seed 1) and on 3 seeds under Verilator | `make coverage` (`top_soak`), `make regress` (seeds 1 to 3) |
| Requests that meet on one register, counter or bank (the table of the specification) | the stated outcome | as stated, including parity at commit and on short and wide actions, discarded dropped returns, pairing waits of 5,000 cycles and a bank switch with returns in flight | `make coverage` (`top_collide_*`) |
| Deparser netlists equal to their RTL after synthesis | equal | equal: the realigner core with its store, output and plan units as black boxes, its pairing stage included, on release 1.6.1 (2026-12-23, 64 s, 198,359 cells at the 0.90 aim). On release 1.6's RTL (2026-12-21, netlists built at the whole-period aim): the realigner's store unit (231 s), output unit (37 s) and plan unit (4 s), and the header engine's template, region and checksum units. `ppu_dprs_rlgn` (core boxed), `ppu_dprs_hdr` (engines boxed, pulse guard off) and `ppu_dprs` were proved on release 1.3's RTL, and `ppu_dprs_cmp` and `ppu_csum_upd` on earlier RTL. Every laid-out unit's routed netlist is proved by `make pnr-unit` | `make eq-unit`, `make pnr-unit` |

### Formal proofs

| Property | Engine | Depth | Result |
| --- | --- | --- | --- |
| Header queue: windows leave in write order, none lost or duplicated, count at most the depth, a slot takes both lanes with no packet, wait at most DEPTH/2 + 1 cycles plus one a slot | abc pdr, smtbmc k-induction | unbounded, DEPTH 4 | proved |
| Realigner core, unicast (every offer a packet's last, no record marked): every header and body byte in its place, every other byte zero, kept packets in order with their port, dropped packets emit nothing, length max(minimum, H' + L - H), error flag. The first packet leaves the core at step 10 (`rlgn:reach`) | abc bmc3 | bounded, 11 cycles, 2 read and 2 egress segments of 8 bytes | holds |
| Realigner core, deep: the same properties at segments of 2 bytes, header regions of 8 bytes, a store of 4 segments and 4 jobs, at most 3 packets a run, egress held ready and every packet kept (`rlgn:deep_bytes`, `rlgn:deep_packets`). The bound holds a packet leaving over three egress beats behind another (`rlgn:deep_reach`, step 12) and chunks that read across the store's last entry, but no reused store entry or job slot | abc bmc3 after dc2 and scorr | bounded, 13 cycles | holds |
| Register port, AXI4-Lite slave: no response without an accepted request, one write and one read in progress at most, B and R held with their data until taken, only OKAY or SLVERR, every ready and valid low in reset, a request taken in the first cycle after reset | abc pdr | unbounded, whole unit, other ports free | proved |
| Register port, no deadlock: a write response within 16 cycles not spent waiting for a slot, a read response within 16, AW, W and AR taken within 16 cycles of the previous response | abc pdr | unbounded, whole unit, other ports free | proved |
| Register port: no combinational path from an input other than `rst_n` to an AXI output | structural check in Yosys | not applicable | holds |
| Deparser pairing, one bank: fills and kept SOPs follow the kept pairs of the ID rule with resynchronisation, in order, with every record and every offer in one pair at most, where offers of one ID repeat up to the packet's last offer and records may be marked (`pair:order`, `pair:sops`). Mismatches, drops, deparse errors and finishes stay within the rule's, and by the unit's own pairing decision a discarded last offer finishes its packet once and an earlier offer never does, every kept job carries the last-offer flag of its offer, a marked record at the head is discarded alone in its cycle and pairs with no offer, and every discarded offer or record counts one mismatch (`pair:events`) | smtbmc bitwuzla | bounded, 8 cycles, 2 read segments of 8 bytes | holds |
| Deparser pairing across the ID wrap: the one-bank properties with the ID narrowed to 5 bits (`PACKET_ID_W`) and each stream starting at any ID (`pair:order_wrap`, `sops_wrap`, `events_wrap`). The bound holds kept SOPs on both sides of the wrap (step 6) and discards at the half-range boundary of the ID rule and across the wrap (step 3) (`pair:reach_wrap`) | smtbmc bitwuzla | bounded, 8 cycles, 2 read segments of 8 bytes | holds |
| Deparser pairing, banks: the n-th packet whose last offer is taken has the bank of the n-th lane entry, and so has every earlier offer of it, the counts of packets never underflow, a pair whose banks differ is never kept, a pairing cycle takes packets of one bank only, forced discards only of old-bank offers with no record queued, and the checks of last offers and marks of `pair:events` (`pair:bank`) | smtbmc bitwuzla | bounded, 8 cycles, one bank turn a run | holds |
| Packet buffer command unit (`ppu_dprs_cmd`), against a reference of the read and release rules: one read command for every return newer than the kept read command, or the first after reset, and none for any other return, in return order packed from slot 0 in the next cycle with the return's ID and copies. Every return beyond its group or older than the kept command is marked and no other. A release names the requested ID two cycles after the request, alone in its cycle after a cycle of `rtn_hold`, and moves the kept command only to a newer ID. Nothing is on the port in reset or in the cycle after it (`cmd:rules`). The unit's kept command equal to the reference's is an induction lemma. The covers reach two reads in a cycle, a read packed into slot 0, both ends of the half-range rule, the ID wrap and a release that moves the kept command and one that does not (`cmd:reach`) | smtbmc bitwuzla k-induction, smtbmc yices | unbounded, 16-bit IDs | proved |
| PTP field and checksum sum (`ppu_dprs_ptp_sum`): the field is `base + now` and the checksum word is the RFC 1624 value from the sum of the field's own words, the UDP zero case included, for every input with true word sums of `base` and `now` (`ptp_sum:equal`). The sum of the field words is shown equal to the shortcut form in `ptp_sum:direct` from four arithmetic laws, each proved over all its inputs (`ptp_sum:fold`, `step`, `link`, `residue`) | smtbmc yices and bitwuzla | unbounded, combinational, one step | proved |
| INT fields and checksum sum (`ppu_dprs_int_sum`): the timestamp and latency fields by their rules, and the checksum word equal to the direct RFC 1624 value over the written bytes, the UDP zero case included, for every input with true word sums of the bases and the time. Proved with the timestamp alone, the latency alone and no field written (`int_sum:csum_ts`, `csum_lat`, `csum_none`) and for the fields (`fields`), from lemmas each proved over all its inputs (`fold`, `step`, `link`, `residue`, `ts_direct`, `lat_direct`, `csum_direct`). With both fields written the check is split into 18 cases that `split` proves to cover every input, run by `make formal-long` | smtbmc yices and bitwuzla | unbounded, combinational, one step | proved, except the case with both fields written (see the known issues) |

The header queue, realigner and register port properties are also
concurrent assertions in the units' bound checkers, which run in the
simulation tests. The pairing checker asserts the counts (fills against
kept pairs, mismatches and discards), the bank of each buffer packet
taken and waiting against a queue of lane entries, that a pair whose
banks differ is never kept, and that a pairing cycle takes one bank. The
bank checker asserts the end of a switch within its bound. The checksum
shortcut is also a concurrent assertion next to every sum unit of the
egress register, and so is the INT one, on every unit whose INT job is
live. Pairing order is checked end to end by the realigner
checker. `make formal` runs 44 tasks, and `make formal-long` the 18 cases of the INT checksum with both fields written.

The beat register of this release delays every packet by one cycle on its
way out of the realigner core, so the realigner tasks run one cycle deeper
than in release 1.3 (11, 13 and, for `rlgn:wrap_reach`, 18 cycles). At the
old depth of 10 no packet left the core at all, and `rlgn:bytes` and
`rlgn:packets` passed a planted fault in the beat register (the skid buffer
fed from the merged beat instead of the register) that they fail at depth
11 (step 10, `a_length`, `a_error_flag`, `a_tx_framing`). Nothing in
`make formal` ties a check's depth to the step its covers reach, so a
later pipeline stage must raise the depths again.

`make formal` passed all 42 tasks of this release in 400 s in the six-core CI run of 2026-12-22 (`int_sum:csum_lat` 219 s, `csum_ts` 102 s, `csum_direct` 83 s). On release 1.4's tree `make formal JOBS=8` passed all 29 tasks in 259 s
on 2026-12-21 on a quiet machine of 8 cores, within the ten minutes we aim
for. The costliest tasks there were `rlgn:bytes` (258 s), `pair:order`
(146 s), `pair:order_wrap` (143 s), `rlgn:deep_bytes` (130 s) and
`pair:sops` (125 s). The two-core CI run took 531 s, and `make formal
JOBS=2` on the split design took 1,095 s on a machine loaded 16 to 25 deep,
with `rlgn:bytes` at 410 s. On one core under a load of about 24,
`rlgn:bytes` took 416 s at depth 11, against 160 s at depth 10 on the
design before the beat register, so it is the task closest to its 600 s
limit.

The deep realigner tasks do not reach a wrap of the store or of the job
table. With 3 packets a run and 4 jobs the job index cannot wrap, and a
cover run of their harness with the wrap covers (`RLGN_WRAP`) at depth 12
reached no packet with a segment in a reused store entry. At 7 packets a
run, `rlgn:wrap_reach` reaches the fifth packet of a run in job 0 again,
with segments in reused store entries, at step 15, and the same packet
leaving over three egress beats behind the others at step 17 (230 s at
depth 18 before the split, not part of `make formal`). The release 1.3
figures below were taken one cycle shallower, before the beat register. The byte and packet checks at that
size to depth 17 were tried and stopped. abc bmc3 spent 74 s of solver
time to reach frame 10 of the byte check and over 2 minutes on frame 12
of the packet check, and abc pdr had not converged on the byte check
after 8 minutes. A second try of the byte check ran 28 minutes on each
of two cores, and abc bmc3 and smtbmc with bitwuzla were both still on
frame 12 when we stopped them. The wrap of the store and job pointers is therefore not
covered by a proof. A table of 2 jobs reached the same case later, at step
21, because pairing then waits for an empty table.

Planted faults, each in a copy of the tree, show what the new tasks
catch. With the pairing's resynchronisation choice made a plain unsigned
compare of the two IDs (`slow_rec`), `pair:order_wrap`, `sops_wrap` and
`events_wrap` failed at step 6, while `pair:order`, `sops` and `events` at
the 16-bit ID passed. With the funnel's two store segments swapped, and
with its upper segment taken from the store's last entry again instead of
entry 0, `rlgn:deep_bytes` failed (`a_body_byte`, step 9). The second
fault is caught without a reused entry, because a packet whose header
grows starts its chunks below its first segment.

### Layout

Layout runs unit by unit, because the whole block is about four million
cells. Every unit uses `syn/pnr/config.mk` and `syn/ppu.sdc` at 333 MHz,
with the WC and BC corners. DRC is the router's own count, as the PDK has
no sign-off deck here.

The ports of a unit are timed against a virtual clock (`port_clk` in
`syn/ppu.sdc`) of the same 3.0 ns period, with the same 600 ps maximum and
50 ps minimum delays and 50 ps of uncertainty. Every port of a unit, and
of the block, meets a register of a neighbour clocked from the same
balanced tree, so after the clock tree the layout gives this clock the
unit's own insertion delay as a source latency, early and late, in one
timing mode for each corner (`syn/pnr/port_latency.tcl`). Before the clock
tree it has no latency, so the synthesis figures do not move. This replaces
the release 1.0 budget, which measured minimum input delays from the ideal
clock edge and gave every input bit of a wide unit a hold chain.

The realigner core (about 880,000 cells) is laid out as its units: the
pairing stage, the store unit, the output unit and the plan unit. The
pairing stage goes through a wrapper in `syn/pnr` that gives it the core's
parameters from the package. The pairing stage and the store unit have wide
strip dies (720 by 320 um and 720 by 400 um) whose long edges face their
neighbours, with pins on M4, M5 and M7, in place of dies sized by their
27,800 and 23,300 pins. The funnel and skid buffer wrappers of release 1.3
are kept, although the output unit now holds both. The header engine is
placed at a density of 0.40 instead of 0.60.

The store, plan and output units are also laid out together, through a
wrapper (`ppu_dprs_rlgn_spo_pnr`) that joins them as the core does and has
the pairing stage's side and the egress as its ports. The window read (plan
to store to plan) and the plan read (plan to store to output) then lie
inside one layout and are timed on their routed wires. Its die is a 1,100 by
340 um strip, with the 16,258 pins of the pairing side along the bottom
edge and the 3,109 of the egress along the top, on M5 and M7. Hold is
repaired with a 30 ps margin. `make pnr-paths UNIT=ppu_dprs_rlgn_spo_pnr`
gives the worst routed path of each read at WC.

Every row below was run by `make pnr-unit UNIT=name` under the port clock
budget, unit by unit with two cores each while other work shared the
machine, and read by `syn/pnr/check_reports.py`. The dates and RTL are in
the last column. There was no single `make pnr` sweep. Release 1.5 laid
out again the units that in-band telemetry changed (the egress register,
the realigner's output unit, the register port and the header engine as
its three units) and laid out the parser's delay line, lane entry and lane
end units and the deparse programs for the first time, all on netlists
built at the synthesis aim of 0.90. The realigner's store unit was laid out
on release 1.5's RTL (release 1.6 changed none of the three units' files) only inside the
joined layout of the store, plan and output units, which stands for it at
the 0.90 aim. Release 1.6 laid out the new command unit and the deparser's
bank unit (through a wrapper with plain ports) and the pairing stage again
(see its row). Release 1.6.1 laid out the egress register and the output
unit after their change, and the bank unit again after the switch end
change. Of release 1.6's 976,941 register bits, 976,785 (99.98%) lie in
units of this table, counted by instance path on the netlist of
`make synth`. The 156 that do not are the header unit's queue pointers and
the marks' delay line, the realigner core's event counts and last-offer
ring, the held finals beside the egress register, and the parser's parity
events. Release 1.6.1 adds the core's two 8-bit counts of last-offer copies
to them. The count was not repeated on this release's netlist.

| Unit | Cells after layout | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted nets | Equivalent | Run |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ppu_cfg` | 27,556 | +1514.27 ps | +34.06 ps | +1626.83 ps | +8.60 ps | 0 | 0 | yes | 2026-12-21, this release |
| `ppu_seg` (second run) | 131,448 | +1468.05 ps | +84.07 ps | +1580.23 ps | +18.23 ps | 0 | 0 | yes | 2026-12-21, release 1.3 RTL, unchanged |
| `ppu_stage` (both lanes) | 297,043 and 6 RAMs | +803.20 ps | +26.56 ps | +1569.06 ps | +5.15 ps | 0 | 0 | yes | 2026-12-21, release 1.3 RTL, unchanged |
| `ppu_hq` | 315,526 | +821.66 ps | +18.17 ps | +1285.71 ps | +8.98 ps | 0 | 0 | yes | 2026-12-21, release 1.3 RTL, unchanged |
| `ppu_phv` | 312,355 | +740.01 ps | +40.77 ps | +1522.32 ps | +4.33 ps | 0 | 0 | yes | 2026-12-21, release 1.2 RTL, unchanged |
| `ppu_dprs_eng` (density 0.40) | 715,067 | +343.79 ps | +60.92 ps | +1251.13 ps | +6.45 ps | 0 | 0 | yes | 2026-12-21, release 1.3 RTL of the engine, the same logic as this release's split engine (see the known issues) |
| `ppu_dprs_cmp` | 152,167 | +940.5 ps | +72.4 ps | +1986.1 ps | +10.8 ps | 0 | 0 | yes | 2026-12-20, release 1.1 RTL of the unit, before the PTP package changes |
| `ppu_csum_upd` | 96,782 | +486.05 ps | +79.71 ps | +1443.00 ps | +9.32 ps | 0 | 0 | yes | 2026-12-21, release 1.2 RTL, unchanged |
| `ppu_dprs_pair_pnr` (pairing stage with its bank unit) | 426,714 | +530.98 ps | +54.58 ps | +1122.72 ps | +23.69 ps | 0 | 0 | yes | 2026-12-22, this release (release 1.3 RTL: 411,853 cells, WC +472.89/+48.47 ps, BC +1092.66/+24.88 ps) |
| `ppu_dprs_fnl_pnr` (funnel and its register) | 8,685 | +1723.80 ps | +59.46 ps | +2045.46 ps | +8.32 ps | 0 | 0 | yes | 2026-12-21, release 1.3 RTL, unchanged |
| `ppu_dprs_rlgn_skid_pnr` (skid buffer) | 37,644 | +1872.45 ps | +44.06 ps | +2100.49 ps | +9.83 ps | 0 | 0 | yes | 2026-12-21, release 1.3 RTL, unchanged |
| `ppu_dprs_rlgn_store` (store unit, 720 by 400 um) | 861,065 | +199.03 ps | +14.76 ps | +870.11 ps | +1.99 ps | 0 | 0 | yes | 2026-12-21, release 1.4 RTL at the whole-period aim, before the wider time job |
| `ppu_dprs_rlgn_spo_pnr` (store, plan and output units joined, 1,100 by 340 um, 30 ps hold margin) | 1,054,590 | +414.67 ps | +17.05 ps | +1291.83 ps | +1.96 ps | 0 | 0 | yes | 2026-12-22, this release |
| `ppu_dprs_rlgn_output` (output unit) | 117,152 | +532.54 ps | +26.76 ps | +1520.92 ps | +8.50 ps | 0 | 0 | yes | 2026-12-22, this release's RTL of the unit, after the egress register change (release 1.6: 113,110 cells, WC +501.51/+20.05 ps, BC +1560.76/+6.64 ps) |
| `ppu_dprs_rlgn_plan` (plan unit) | 2,865 | +1205.23 ps | +32.10 ps | +1797.07 ps | +9.27 ps | 0 | 0 | yes | 2026-12-21, release 1.4 RTL, unchanged |
| `ppu_dprs_ptp` (egress register with the INT sum units) | 106,159 | +318.20 ps | +13.11 ps | +1350.15 ps | +3.45 ps | 0 | 0 | yes | 2026-12-22, this release's RTL of the unit, after the egress register change (release 1.6: 100,491 cells, WC +319.21/+29.57 ps, BC +1324.18/+4.78 ps) |
| `ppu_dprs_eng_csum` (header engine's checksum unit) | 125,087 | +451.10 ps | +48.99 ps | +1432.56 ps | +5.03 ps | 0 | 0 | yes | 2026-12-21, this release |
| `ppu_dprs_eng_tmpl` (header engine's template unit, 30 ps hold margin) | 347,192 | +293.45 ps | +55.34 ps | +1293.60 ps | +7.77 ps | 0 | 0 | yes | 2026-12-22, this release, second run (the first, with a 10 ps margin, missed BC hold by 6.76 ps) |
| `ppu_dprs_eng_region` (header engine's region unit) | 225,169 | +847.21 ps | +48.73 ps | +1588.98 ps | +4.19 ps | 0 | 0 | yes | 2026-12-21, this release |
| `ppu_parser_dly` (one stage's result delay line, 44 cycles) | 116,133 | +2159.09 ps | +69.82 ps | +2249.72 ps | +6.57 ps | 0 | 0 | yes | 2026-12-21, this release. The shorter lines of the later stages are the same RTL |
| `ppu_parser_entry` (lane entry and start entries) | 44,017 | +1885.40 ps | +31.09 ps | +2107.81 ps | +4.00 ps | 0 | 0 | yes | 2026-12-21, this release |
| `ppu_parser_end` (lane end) | 71,367 | +1936.37 ps | +6.61 ps | +2122.46 ps | +4.19 ps | 0 | 0 | yes | 2026-12-21, this release |
| `ppu_dprs_cmd` (packet buffer command unit) | 637 | +979.34 ps | +27.31 ps | +1675.04 ps | +10.40 ps | 0 | 0 | yes | 2026-12-22, this release |
| `ppu_dprs_bank_pnr` (deparser bank unit, through a wrapper with plain ports) | 659 | +1605.59 ps | +31.60 ps | +2104.96 ps | +9.44 ps | 0 | 0 | yes | 2026-12-23, this release, first attempt, 37 s (release 1.6: 661 cells, WC +1606.30/+31.14 ps, BC +2108.36/+8.82 ps) |
| `ppu_dprs_prog_pnr` (deparse programs, through a wrapper with plain ports) | 81,466 | +944.03 ps | +31.91 ps | +1625.75 ps | +6.88 ps | 0 | 0 | yes | 2026-12-21, release 1.4 RTL of the unit, unchanged |

The pairing stage grew from 194,539 cells after synthesis to 411,853, of
which 173,551 are hold buffers, and its BC hold margin is +24.88 ps. The
first hold repair after its clock tree stopped at its buffer limit, and a
second, uncapped pass in `syn/pnr/cts_repair.tcl` finished it. The port
clock latency that this repair used (609 to 643 ps at WC) was larger than
the one at sign-off (480 to 545 ps). We have not found why.

`ppu_seg` missed BC hold by 4.23 ps on its first run (103,443 cells), on
an input path that met by +15.0 ps after global routing and lost 22.7 ps
of data path delay when its detailed route from the pin came out shorter
than the global route's estimate. Its second run repaired hold with a
30 ps margin, as `ppu_stage` does, at the cost of about 28,000 hold
buffers. The BC hold margins of `ppu_phv` (+4.33 ps), `ppu_stage`
(+5.15 ps) and `ppu_hq` (+8.98 ps) are thin, so a small change to one of
these units can need a larger margin. The store unit's own is +1.99 ps
(after 67,332 hold buffers at global routing), and its hold repair used
a port clock latency of 596 to 700 ps at WC against 480 to 565 ps at
sign-off, the pattern seen on the pairing stage. The header
engine's is +6.45 ps and the output unit's +4.76 ps.

The joined layout of the store, plan and output units grew from 684,470
cells after synthesis to 1,054,590, with 215,945 hold buffers inserted
(137,266 after the clock tree and 78,679 at global routing). Its BC hold
margin is +1.96 ps, on an egress output from the skid buffer (`tx_data`),
although the repair aimed 30 ps above zero. Its hold repair at global
routing used a port clock latency of 566 to 710 ps at WC against 446 to
577 ps at sign-off, the same pattern again. Its worst WC setup path is the
plan read, +414.67 ps from the plan register's chunk to the funnel's header
register, and the window read meets WC setup by +912.61 ps, from the head
register into the plan's slot counts. The run took 137 minutes
(synthesis 5, layout 120 and equivalence 12) on two cores, with a peak of
15.2 GB in global routing.

## Known issues

Layout and timing:

- `make synth` of release 1.6.1 met the clock with ideal clocks by
  +86.0 ps, 58.9 ps less than the run of 2026-12-23 on the RTL before the
  switch end change, and its layout estimate fell from +449 to +387 ps.
  Both worst paths lie in units that change did not touch (the egress
  register's checksum and header engine 0's checksum unit). Two
  `make synth-unit` runs of the egress register gave identical netlists,
  so a unit's synthesis repeats exactly, but the cause of the shift in
  the whole block, and of its CPU time rising from 504 to 1,136 s, was not
  traced.
- The egress register change (the presented beat's time fields summed a
  cycle ahead) changed the output unit, and the joined layout of the store,
  plan and output units was not run again on it. By `make synth-unit` at
  the 0.90 aim the output unit's layout estimate rose from +6.66 to
  +166.55 ps, and the egress register's fell from +59.94 to +47.28 ps on
  its `in_ptp` port path under the 600 ps port budget, because that input
  now feeds one more set of sum units. The egress register grew by 6,753
  cells, and its BC hold margin is +3.45 ps.
- The realigner's store unit was laid out on this release's files only
  joined with the plan and output units, and its own row is of release 1.4
  RTL. The whole header engine's row is of release 1.3 RTL. Its three
  units were laid out on release 1.5 RTL, which this release changed only
  around them, and meet every check. The template unit's first run missed
  BC hold by 6.76 ps (TNS -12.26 ps) after detailed routing, and its
  second run, with a 30 ps hold margin
  (`syn/pnr/config.mk`), met it by +7.77 ps.
- The split of the realigner core puts the window read (plan to store to
  plan) and the plan read (plan to store to output) through the store unit
  within one cycle. The joined layout of the store, plan and output units
  times both on routed wires and meets every path at both corners, and
  `make pnr-paths` gives the two reads +912.61 ps and +414.67 ps at WC.
  The units' own layouts still time each
  of these ports against the 600 ps budget, which does not add up across
  the units, and every other unit boundary of the block, the pairing stage
  to the store among them, is timed against that budget only.
- The joined layout's BC hold margin is +1.96 ps, on an egress output,
  although the repair aimed 30 ps above zero, so a small change to the
  output unit can need a larger margin.
- Of the block's 976,941 register bits, 156 lie in no layout: the header
  unit's queue pointers and the marks' delay line, the realigner core's
  event counts and last-offer ring, the held finals beside the egress
  register, and the parser's parity events. Only the 44-cycle delay line
  of stage 0 was laid out. The shorter lines of the later stages are the
  same RTL with a smaller `DELAY`. The deparse programs and the deparser's
  bank unit were laid out through wrappers with plain ports, because the
  check of each unit's routed netlist against its own ports, which leave
  outputs of its register interface undriven, gave no answer.
- The BC hold margins of the new parser units (+4.00 to +6.88 ps) and the
  lane end's WC hold margin (+6.61 ps) are thin.
- There was no `make pnr` sweep from scratch on the final RTL. The table
  is assembled from single-unit runs of 2026-12-20 and 21, each on RTL that
  has not changed since for that unit, except where its row says so.

Equivalence and gate level:

- The 12-stage top netlist that `make gates` runs is not proved equal to
  the RTL. `make gates` was not run on releases 1.1 to 1.4, and its
  wrapper had fallen behind the top's ports (the per-frame receive time of
  release 1.2). It was brought up to date in release 1.5 and passes on
  this release on seeds 1 and 2.
- The realigner core is proved in parts: its store, output and plan units
  alone, and the core with those three as black boxes (`make eq-unit`,
  release 1.4 RTL). The whole core was not checked in one piece, and the
  split header engine is proved unit by unit, not whole. The units that
  in-band telemetry changed were proved equal only through their routed
  netlists (`make pnr-unit`).
- The header unit passes only with the checker's output pulse guard off.
  With it on, the check gives no answer, because the record bit 8,421
  (the last header bit of the second record, from the checksum patch
  logic) may pulse where the RTL's cannot. That bit feeds a register.
- `make eq-unit` names no black boxes for a unit, so the boxes above are
  given on its command line. The unit gate-level runs need the unit's
  `make synth-unit` first.
- Synthesis made register bits constant by taking a power-up value for
  registers that no reset sets (5,976 in `make synth` of 2026-12-23).
  Whether the 594 of them in the header engine's own synthesis (release
  1.4) can show after reset is not proved, because the check ran out of
  memory. In a simulation from an
  unknown state they remove unknown values rather than add them.
- The reset-from-unknown bench sends no traffic, so the PHV, command and
  egress valids are seen only at rest, and it checks that each control
  output is known, not that it is low. On the netlist the constant register
  bits above cannot show an unknown value, so only the RTL run covers them.
- The realigner bench reaches a single record in the pairing queue at the
  first allocation (the case behind the gate-level fault fixed in release
  1.0), with the buffer packet before and after the record, and fails when
  it does not. On the netlist the single record is inferred from the
  ports, and only the RTL runs read the queue itself.

Configuration banks:

- The top-level bank checker holds a bank from lane entry until the
  packet's PHV has left and its buffer packet has been read. The time a
  return spends in the header engines after that is not covered, and the
  checker assumes that the packet buffer never drops a kept packet.
- Force-complete with a return still inside the header engines may
  discard that return's buffer packet, which the specification allows, and
  `bank_force_engines` runs this case with every assertion on. The
  realigner checker takes the copy of an old-bank offer that pairing may
  have found without a return while the force was on as either sent or
  discarded, and after such a discard the later copies of the same packet
  may carry the earlier returns. Every other copy must leave in order with
  its data, length, error flag and finish. So the checker misses a discard
  of such an offer made after its return had reached the pairing head. The
  forced discard rules themselves are proved in `pair:bank` (bounded at 8
  cycles, one bank turn a run) and are not repeated as concurrent
  assertions of the pairing checker.
- `bank_switch_discard` judges the end of each switch from the ports: the
  discard came no later than the cycle before `irq` rose, or before the
  `MAU_MISMATCH` read that counted every discarded offer, which is one
  cycle looser than the tightest reading. The testbench's bank model now
  lets a discarded last offer finish up to the pairing head bounds after
  its return or offer was taken, the unicast discards included, and keeps
  a forced or late last offer's finish open from its SOP take. It applies
  those bounds while `tx_ready` is low too, where the specification states
  them only with `tx_ready` high, and its verdict at the test's deadline
  rests on the same port evidence that the test gives it.
- The pairing head bounds of the specification (43 cycles from return
  acceptance, 11 from an offer's SOP segment) are derived from the
  pipeline, not observed at their worst. A probe over five top-level tests
  saw at most 18 and 6 cycles, and no test builds the backlog of marked
  returns behind the 43.
- The design review's C1 case at its own figures (`bank_c1`) and the ID
  wrap test (`bank_wrap`) run in `make load` only, because they took 27
  and 18 minutes on the loaded machine. CI runs the shorter `bank_c1_short`,
  which wraps the IDs during the pending switch and must leave more than
  2^15 old-bank packets in flight.
- In each stage, synthesis merged the c2 bank flop of each lane with the
  window's bank flop, so one flop drives the 2,592 TCAM word selects through
  a buffer tree. The c2 match path still met with +680.8 ps in the unit run
  (`make synth-unit UNIT=ppu_stage`).
- Mutants m02 and m16 left the table because the banks removed their
  lines, and were not replaced, so the release 1.0 draw now holds 28 rows.
  Mutant m31 is killed by the realigner test's limit on a pending switch,
  m35 and m39 by the bank checker's bound on the end of a switch, m37, m42
  and m45 by checker assertions, rather than by a data comparison. m45 is
  caught only by the top-level switch-end test, which takes about three
  CPU minutes, so its mutant run keeps that test's own time limit instead
  of the 240 s of the other rows.

In-band telemetry:

- The INT checksum with both fields written has no complete proof. The
  check as one task was not decided in 480 s, and its split into 18 cases
  (`make formal-long`) proved cases 00, 01, 04, 05 and 15 in 117 to 243 s
  each, while cases 02 and 03, where the timestamp add carries out of bit
  63, were not decided in 480 s and the others were not run to the end.
  The next step is a further split of those cases (the checksum part at
  0x0000 or 0xFFFF, either field zero). The same equality runs as a
  concurrent assertion on every INT sum unit in every simulation, and the
  cases with one field or none are proved in `make formal`.
- `top_int_arith` places every frame but the design review's own case at
  segment 0 of its egress beat, so its carry corners are never combined
  with a non-zero wire offset, and it uses no tunnel carriers. The other
  INT tests reach those combinations at random.
- The INT test graph ends the parse at GENEVE options longer than 8 bytes
  and parses IPv4 and TCP options ahead of INT only outside a tunnel. The
  specification's 192-byte limit for a transit hop is stated, not tested
  at its edge.
- The INT egress stack check (`dv/gen/check_int.py`) counts each length
  from its header to the end of the frame, so an Ethernet pad or trailer
  would be reported as a length error. The INT frames of the tests are
  long enough to need no pad.
- The shim's `info` field of the test packets carries the original DSCP in
  its top 6 bits for INT marked by DSCP. That layout is the test's choice
  and was not checked against the INT-MD text, which the block does not
  read.
- The INT sum checker compares a unit's fields and checksum only while the
  unit serves a live INT job. A PTP job feeds the same inputs, and the
  unit's results are then not used.

PTP transparent clock:

- The egress register `ppu_dprs_ptp` met 333 MHz alone by only +20.6 ps
  with ideal clocks in release 1.3, on the path from the `ts` port into
  the registered word sum of the time. `ts` is now registered at the port,
  and that path meets by +538.88 ps (`make synth-unit UNIT=ppu_dprs_ptp`,
  at the synthesis aim of the whole period). The unit's worst path is now
  from its `in_ptp` input port under the 600 ps port budget, +92.95 ps with
  ideal clocks and +104 ps by the layout estimate at that aim, which is
  under the 150 ps we aim at for the block. The change moved the PTP lag
  from two cycles to three, which software folds into `PTP_DELAY` like the
  other fixed latencies.
- `top_ptp_arith` reaches some of its 38 corners with only one or two
  frames on seeds 1 and 2 (the product fraction at 0xFFFF, an IPv6 UDP
  result of 0x0000, a field word sum at a multiple of 0xFFFF), because the
  bytes ahead of a SOP follow the egress timing. A change of that timing or
  another seed can fail it on a corner not reached rather than on a fault.
- A record whose payload offset lies past the end of its buffer packet,
  which the parse rules never produce, leaves with `H' + L - H` bytes, and
  a PTP field beyond that end would be written into the next packet. The
  realigner checker asserts that this never happens.
- The specification lets a return accepted within two cycles after a write
  of `PTP_DELAY_HI` or `PTP_BYTE_TIME` use either value. The register port
  presents a write two cycles after its handshake, and the header engines
  take both values in the cycle of acceptance.
- The header-record queue grew from 310 to 582 bits a record pair for the
  PTP job, which adds 5 register-file macros (211 in all).

Multicast copies:

- The M1 test (egress held over more than 2^15 packets) and the ID wrap
  test run only in `make regress`, for their 4 to 6 CPU minutes. CI runs
  the other review findings' tests.
- The testbench's multicast model takes a copy whose return was accepted
  within 43 cycles of a force taking effect as either sent, or discarded
  with its return, and the egress decides which. It discards an old-bank
  offer with no return 11 cycles after its SOP segment is taken. A run in
  which such a copy is a drop or a deparse error leaves `DP_ERR`,
  `MAU_MISMATCH` and `DROPS` unjudged, copies missing from a group are
  taken to be its last ones without a check, and the per-cycle PTP and INT
  check of a waiting beat does not skip such copies. The unicast model's
  force discard and the monitor of `top_mc_bank` keep their earlier,
  approximate timing.
- Pairing discards offers without a return one a cycle at its head, so a
  copy behind many lost returns waits a cycle for each. The latency figure
  of the specification leaves such discards out, as it was made to after
  `top_mc_m4` showed a copy behind nine lost packets at 34 cycles.
- The specification's first draft sent the release within four cycles of
  the force taking effect. The register port presents the write two
  cycles after its handshake, and the release leaves five cycles after it,
  so the specification gives eight cycles. This was settled before release.
- The pairing proofs with copies are bounded at 8 cycles, and the
  realigner proofs drive the core with unicast offers only, so copies
  through the realigner core are checked in simulation and by the bound
  checkers, not by proof.
- The header unit bench now builds any checksum case that its random
  traffic missed in a directed phase at its end, and passes on seeds 1 to
  6 (seed 3 failed its coverage check before). The bench was not run under
  Verilator or as a netlist after the change.

Reset and bound checkers:

- The bound checkers do not judge the edge that ends a reset for rules
  that look a cycle ahead or back (holds, `|=>` and `$fell` rules), because
  after a reset of one cycle the state sampled there is from before the
  reset. The mends of the holds on the egress, the buffer read port, the
  returns, the skid buffer and the egress register, of the queue's progress
  rules, the bank switch end, the receiver's tags and the interrupt were
  each seen failing on a one-cycle reset before the change. Those of the
  command unit, the pairing marks, the lane slot gap, the readback return,
  the receiver's discard and the AXI master holds were made for the same
  cause without a run that fails them.
- The stray return of `top_mc_reset` follows a reset of seven cycles only,
  and the one-cycle reset of `top_reset` lands on 64-byte frames, so it
  cuts no frame on the egress. The six-cycle reset before it does.

CI time:

- `.ci/run` of release 1.6's tree (before the egress register change and
  the shared test harness build below) was timed on 2026-12-22 in a fresh
  clone with an empty HOME and `CI=true`, pinned to two cores with
  `taskset`, while other work ran on the remaining six. It passed every
  goal in 5,390 s (89.8 minutes): lint 112 s, test 574 s (19 runs), elab
  5 s, coverage 2,708 s (66 runs), formal 915 s (44 tasks), mutants
  1,076 s (68 rows). That is within the 90 minutes by only 10 s.
- Since that run, the test runner compiles each test's C++ harness once
  into a shared library that the simulator loads, instead of once a run,
  and the lint steps run two at a time. On two cores of the loaded machine
  this took `make test` from 1,096 to 699 CPU s with identical logs, and
  five mutant rows from 268 to 142 CPU s with the same verdicts. `.ci/run`
  of release 1.6's tree with these runner changes alone (before the egress
  register change and the header bench phase) passed on two cores in
  3,533 s: lint 109 s, test 274 s, elab 5 s, coverage 1,875 s, formal
  800 s, mutants 470 s. The machine was more loaded during the first run,
  and coverage, which the change did not touch, fell by 833 s between the
  two, so on a quiet two-core machine we expected the whole run to take
  about 80 minutes.
- `.ci/run` of release 1.6.1 was timed on 2026-12-23 in fresh clones with
  an empty HOME and `CI=true`. The tree before the last testbench model
  change passed pinned to five cores in 2,055 s (lint 115 s, test 164 s,
  elab 3 s, coverage 1,092 s with 68 runs, formal 495 s with 44 tasks,
  mutants 186 s with 73 rows), while `make regress` and `make load` ran
  on the machine's other cores and shared them.
  The final tree, whose only later commits are to this README, passed
  pinned to two cores in 2,938 s (lint 65 s, test 162 s, elab 3 s,
  coverage 1,831 s, formal 499 s, mutants 378 s), with `make load`
  running on the other six cores. That is within the 90 minutes.
- `make regress` ran whole on 2026-12-23 on release 1.6.1 (174 runs, three
  at a time, 2,357 s beside the coverage and CI runs): all passed.
  `make load` ran whole on the same day and RTL (16 runs, three at a
  time, 4,924 s beside the other runs): all 16 passed, with the figures
  of the rows that cite them. `top_mc_rate_load` took 2,184 and 3,589 CPU s
  on seeds 1 and 2, against about 1,287 s each on the RTL before the switch
  end change. The machine was shared throughout, and the rise on seed 2
  was not traced.
- Branch coverage (93.4%) is below release 1.1's 96.7% because the unit benches left
  the coverage set (their Verilator coverage builds cost 5 to 17 CPU
  minutes each). Adding `lane` back would bring it to about 96%.
- `bank_switch_mix` drew its eight switch gaps so that they could outlast
  its 900 packets, so the test ended its traffic before the last switch on
  some random streams (under Verilator, and under the simulator once the
  parity priority test's testbench changes were added). The gaps are now drawn to fit. The test
  still runs under the simulator in CI and was not run again under
  Verilator.
- `top_cfg` and `top_collide_wait` ran past their 400 s limits on a machine
  loaded about 40 deep. Their limits may be tight on a slow machine.
- The formal task `rlgn:bytes` runs one cycle deeper than in release 1.3
  and took 416 s on one core of a machine loaded about 24 deep, against its
  600 s limit (228 s in the two-core CI run). In release 1.3 it timed out
  once at 602 s on a loaded machine at the shallower depth. `make formal`
  took 1,095 s on two cores shared with layout runs and 531 s in the
  two-core CI run, against the ten minutes we aim for, and 259 s on a quiet
  machine of 8 cores.

Layout flow:

- Under the port clock budget the stages before the clock tree time the
  WC corner alone, detailed routing and fill run in one mode, the flow's
  final constraints hold the WC mode only, and the insertion delay is read
  from the text of the timing report.

Verification:

- The realigner checks of `make formal` are bounded: at 10 cycles with
  8-byte segments, where only packets that leave in the first egress beat
  are checked whole, and at 12 cycles with 2-byte segments, which reaches
  a packet leaving over three egress beats behind another but no reused
  store entry or job slot. At seven packets a run the wrap of both is
  reached at step 14 and the full case at step 16 (`rlgn:wrap_reach`, not
  in `make formal`), but the byte and packet checks at that size did not
  finish to depth 17 in 28 minutes, so the wrap of the segment store and
  the job pointers has no proof. The checks pair records and buffer packets
  one to one, hold the egress ready in the deep tasks, and reset only at
  the start. The pairing checks are bounded at 8 cycles, and reach the ID
  wrap only at a 5-bit ID. The header queue is proved at a depth of 4, and
  its 16-window wait bound follows from the same rule without a proof.
- No mutant rows were drawn from the lines release 1.4 added (the beat
  register of the realigner's output unit and the `ts` port register of
  the egress register). A fault in the beat register's select is caught by
  the realigner proofs at their new depth (a planted copy, see Formal
  proofs), but not by a mutant row.
- The m62 proof builds the egress register with 8-byte segments, because
  at 64 bytes it takes over 3 minutes to elaborate. That its valid and
  ready logic reads neither the segment size nor the header length was
  read from the code, not proved. Mutants m71 and m74 are killed by
  checker assertions that rebuild the last-offer counts from the same
  signals the design counts, and m72 also by `a_end_after_old`, which does
  not. No bench scoreboard kills any of the five.
- Mutant m04 is waived: with no valid segment the deparser's beat queue
  takes an empty beat, which changes only `pbr_ready` timing and no egress
  data. Mutant m29 is waived: the register port never reads deparse
  program word 200, the only address where the mutated compare differs.
- The inserted bytes of the deparser throughput runs follow the L4
  header, and the removal of 1 to 64 bytes is of a shim the parser skips,
  so slot-off removal is tested only in steps of four bytes (tags and
  options, up to 64). On the removal runs the ingress cannot exceed
  400 Gb/s, so owed runs are short and the throughput rule is weaker there
  than on the insertion runs.
- The largest header region in the latency run is the largest well-formed
  one (206 bytes). A program can emit up to 254 bytes by setting exclusive
  headers together.
- The tunnel test graph takes IPv6 next headers 4, 8, ... 56 for extension
  headers, so that it fits 32 entries a stage. GENEVE frames with options
  are not parsed past the options.
- A returned ID ahead of the buffer head by 2 to 2^15 - 1 is not tested,
  because the model cannot predict which buffer data it pairs with.
- A counter read in the cycle it increments is not tested beyond order
  and an upper bound. `top_collide_parity_prio` checks the `PARITY_INFO`
  priority of wide-action reads of several stages and both lanes in one
  cycle and the two detections of a commit, but not the order of a TCAM,
  short-action and wide-action detection of one stage in one cycle, because
  the specification does not fix the cycle of a commit's detection against
  a packet's read closely enough to arrange it. Pairing waits are tested
  to 5,000 cycles.
- The soak test never overflows the header queue, mixes in no return
  faults, table commits or readbacks, inserts bytes only into packets the
  testbench builds under the edit graph, and measures no latency or
  throughput.
- Only the fixed and edit parse graphs fit in 11 stages, so the tunnel and
  looping graphs, `top_errors_bounds`, `top_cfg` and coverage run at 12
  stages only. Nothing in the 11-stage tests checks the stage count the
  simulator built, beyond the 51-cycle lane latency they print.
- `dprs_hdr` can miss its own capacity-error coverage goal on some seeds
  outside the list (Verilator seed 15), because its generator may produce
  no over-capacity packet.
- The realigner scoreboard keeps its packet classes inside the checker
  module, and Verilator's file-name and unused-member warnings on them are
  waived in `rtl/lint.vlt`.
