# Andesite-PPU

Andesite-PPU is a programmable packet parser and deparser for one 400 GbE
port group. It takes the 2,048-bit segmented MAC client bus, parses the
first 256 bytes of every packet in two 12-stage lanes into a 4,096-bit
packet header vector (PHV), and rebuilds each packet from the PHV returned
by the match-action pipeline and the packet held in an external buffer. One
333 MHz clock drives the whole block, with ASAP7 as the reference PDK.

Every feature of the requirements is built and runs at the top level.
Two release checks are still open, the gate-level smoke test and a layout
of every unit that meets timing, so the block is not yet named release 1.0
(see the known issues).

```
 rx bus ──► ppu_seg ──► ppu_hq ──► lane 0: stage 0 … stage 11 ──► ppu_phv ──► PHV out (2 slots)
   │          │                    lane 1: stage 0 … stage 11 ──┘
   │          └──► packet buffer write
   │
 PHV return (2 slots) ──► ppu_dprs ◄── packet buffer read (6 segments)
                             └──► egress bus (4 segments)
 AXI4-Lite ──► ppu_cfg ──► maintenance slots, deparse banks, counters, irq
```

## Features

- Segmented receive bus of four 64-byte segments, up to four packet starts
  a beat, idle beats inside packets, bus faults counted with a defined
  outcome each, receive errors carried to the egress.
- 16-window header queue feeding two lockstep lanes, two packets a cycle.
- Twelve stages a lane with a fixed 4-cycle loop: 256-byte barrel shifter,
  key picks and a 64-bit inverse butterfly, 32 shared TCAM entries a stage
  with first-match priority and parity, length modes with round-up, VLAN and
  MPLS stack counters, window bounds, payload mark, 64-byte Benes field
  extraction into 16 PHV slices, IPv4 verify and checksum state for four
  roles.
- PHV of 64 8-bit, 96 16-bit and 64 32-bit containers with metadata
  (ID, port, timestamp, window length, error code, flags and stop stage,
  header-valid bits, payload offset, checksum state, egress port, drop).
- Deparser with two header engines (512-port Benes into a template image,
  emit mask, compaction, checksum rewrite), a realigner that builds four
  egress segments a beat from six buffer segments a beat, padding to 60
  bytes, pairing by ID with resynchronisation, and a double-buffered
  deparse program.
- AXI4-Lite register port with staged, atomic commits and readback through
  maintenance slots, 16 counters, parity status and a level interrupt. The
  C register header is `sw/ppu_regs.h`.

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
| `make test` | Every test of `dv/tests.list` on its seeds, closing with `N passed, M failed` |
| `make elab` | Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | Line and branch coverage of `rtl/` and the test plan's cover points, from 28 runs under Verilator (`dv/coverage.mk`, exclusions in `dv/coverage_exclude.txt`) |
| `make formal` | SymbiYosys proofs of the header queue and the realigner core at small sizes (`dv/formal`) |
| `make mutants` | The 30 RTL mutants of `dv/mutants/mutants.tsv`, each in a copy of the tree against its named test |
| `make load` | The 20,000-packet throughput runs of `dv/top/load.list` (not part of CI) |
| `make synth` | Synthesis of the whole block at the slow corner (not part of CI) |
| `make synth-unit UNIT=name` | Synthesis of one unit at the slow corner (not part of CI) |
| `make pnr`, `make pnr-unit UNIT=name` | Synthesis, layout at the WC and BC corners and equivalence of each unit of `syn/pnr/units.mk`, read by `syn/pnr/check_reports.py` (not part of CI) |
| `make gates` | The synthesized netlist in the simulator: the smoke test and reset from an unknown state (not part of CI) |

`.ci/run` installs what the checks need and runs the test command above.
Tools and versions are listed in `tools/README.rst`.

## Measured results

The simulation figures are printed by the tests named. The synthesis
figures are from the synthesis tool's own timing before placement, with the
constraints in `syn/ppu.sdc`, taken on 2026-12-20 on the RTL of this
release. `make load`, `make synth`, `make pnr` and `make gates` were run by
hand on the same day and are not part of CI. `make load` and `make pnr` ran
before the reset of the AXI read response was added, which is the only
design change since.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Lane entry to PHV valid | one constant, at most 56 cycles | 55 cycles on every packet and error path | `make test` (`top_smoke`, `top_errors`, `lane`) |
| Receive SOP beat to PHV valid at line rate | at most 72 cycles | 60 to 61 cycles (64-byte frames), at most 62 in the uniform mix, at most 67 in the other tests | `make test` (`top_line64`, `top_mix`), `make load` (`top_uniform`) |
| Header queue overflow, 20,000 64-byte frames at 595.2 Mpps | 0, every PHV delivered | 0, 20,000 PHVs | `make test` (`top_line64`) |
| Header queue overflow, 20,000-packet mix at 400 Gb/s, 90% 64-byte frames | 0, every PHV delivered | 0, 20,000 PHVs on two seeds | `make test` (`top_mix`) |
| Header queue overflow, 20,000 frames drawn uniformly from 64 to 9,216 bytes at 400 Gb/s | 0, every PHV delivered | 0, 20,000 PHVs on seeds 1 and 2, every packet out once, in order, bodies unchanged | `make load` (`top_uniform`) |
| Return accepted to first egress segment | at most 32 cycles | 23 to 25 cycles over 300 isolated packets (no edit, 64 bytes inserted, 64 removed, largest header region) | `make test` (`top_dp_latency`) |
| Deparser throughput, egress ready paced at 400 Gb/s, 1 to 64 bytes inserted in every packet | the throughput rule of the specification | no short run, 1.000 of 400 Gb/s over the owed cycles, small-frame and uniform mix | `make load` (`top_insert_small_load`, `top_insert_uniform_load`) |
| Deparser throughput, 1 to 64 bytes removed from every packet | the throughput rule of the specification | no short run, 0.983 to 1.004 of 400 Gb/s over the owed cycles | `make load` (`top_remove_small_load`, `top_remove_uniform_load`) |
| tshark re-dissection of the egress with checksum validation | clean | clean on every top-level run that edits | `make test`, `make load` |
| Line coverage of `rtl/` | 90% | 99.4% (1,150 of 1,157 Verilator line points; bound checkers, RAM models and 3 listed exclusions left out) | `make coverage` |
| Branch coverage of `rtl/` | 90% | 95.5% (1,309 of 1,370) | `make coverage` |
| Test plan cover points | every one hit | 43 of 43 hit | `make coverage` |
| RTL mutants, 30 drawn, 15 in control logic | every one killed, proved equivalent or waived (at most two) | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |
| Whole block at 333 MHz, ASAP7 slow corner | 3.0 ns met | met, worst slack +83.4 ps by ideal clocks, +5 ps by the layout estimate | `make synth` |
| Stage loop paths (c0 shift, c2 match, c3 next offset) | 3.0 ns met | +843.7, +316.0 and +710.7 ps | `make synth` |
| Size | none | 3,968,545 cells, 905,127 registers, 726,207 um2 including 206 RAM macros | `make synth` |
| Control outputs after reset from an unknown state | every one known | every valid, ready, AXI response and irq known from the first cycle after reset, on the RTL and on the 12-stage netlist | `make gates` |
| Gate-level smoke test, 12 stages | passes | fails, egress data bytes read as zero | `make gates` |

### Formal proofs

| Property | Engine | Depth | Result |
| --- | --- | --- | --- |
| Header queue: windows leave in write order, none lost or duplicated, count at most the depth, a slot takes both lanes with no packet, wait at most DEPTH/2 + 1 cycles plus one a slot | abc pdr, smtbmc k-induction | unbounded, DEPTH 4 | proved |
| Realigner core: every header and body byte in its place, every other byte zero, kept packets in order with their port, dropped packets emit nothing, length max(minimum, H' + L - H), error flag | abc bmc3 | bounded, 10 cycles, 2 read and 2 egress segments of 8 bytes | holds |

Every property is also a concurrent assertion in the unit's bound checker,
which runs in the simulation tests. `make formal` took about five minutes
in the CI run.

### Layout

Layout runs unit by unit, because the whole block is about four million
cells. Every unit uses `syn/pnr/config.mk` and `syn/ppu.sdc` at 333 MHz,
with the WC and BC corners. The figures were taken on 2026-12-20 by
`make pnr-unit UNIT=name`. DRC is the router's own count, as the PDK has no
sign-off deck here.

| Unit | Cells after layout | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted nets | Equivalent |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ppu_cfg` | 31,061 | +1438.2 ps | +75.4 ps | +1596.8 ps | +7.9 ps | 0 | 0 | yes |
| `ppu_seg` | 134,116 | +943.9 ps | +51.6 ps | +1367.1 ps | +7.2 ps | 0 | 0 | yes |
| `ppu_stage` (both lanes) | 333,039 and 6 RAMs | +202.3 ps | +40.9 ps | +1312.9 ps | +5.3 ps | 0 | 0 | yes |
| `ppu_csum_upd` | 104,091 | +604.6 ps | +75.5 ps | +1536.9 ps | +9.5 ps | 0 | 0 | yes |
| `ppu_dprs_cmp` | 187,770 | -21.5 ps | +57.1 ps | +1241.5 ps | +5.9 ps | 0 | 0 | yes |
| `ppu_hq` (second run) | 510,868 | +223.3 ps | +61.5 ps | +1153.7 ps | +6.9 ps | 0 | 0 | yes |
| `ppu_phv` (second run) | 548,581 | -115.4 ps | +43.2 ps | +1167.8 ps | -0.7 ps | 0 | 0 | yes |
| `ppu_dprs_pair` (second run) | 699,394 | -169.6 ps | +66.4 ps | +986.4 ps | +0.8 ps | 0 | 0 | yes |

`ppu_stage` met BC hold on its second run, with a 30 ps hold margin for the
RAM write pins, resumed from global routing. `ppu_hq`, `ppu_phv` and
`ppu_dprs_pair` finished on their second runs, when the machine was less
loaded. `ppu_phv` and `ppu_dprs_pair` miss timing (see the known issues).

## Known issues

Gate level:

- `top_smoke` fails on the 12-stage synthesized netlist started from an
  unknown state (`make gates`, seed 1): packets leave with the right
  lengths, ports and error flags, but their data bytes read as zero, and
  the run then stops on the watchdog. The RTL passes the same test. The
  cause is not found yet. Suspects are unknown values in unreset data
  storage that the cell models spread more widely than the RTL does, and
  the 5,843 register bits that synthesis turned into constants. A run of
  the netlist from a random two-state start, to tell these apart, needed
  more than 18 GB and was stopped. Until the failure is explained, the
  netlist is not known to carry data correctly.

Layout and timing:

- After two layout runs each, `ppu_phv` misses WC setup by 115.4 ps (TNS
  -5,249 ps) and BC hold by 0.7 ps, and `ppu_dprs_pair` misses WC setup by
  169.6 ps (TNS -1,016 ps) with hold met. On the first runs of `ppu_phv`,
  `ppu_hq` and `ppu_dprs_pair`, hold repair after the clock tree ran past
  an hour on each, with the worst hold slack still at -104 ps, -251 ps and
  -774 ps when the runs were stopped. `ppu_hq` passed on its second run.
  The runs point to the port hold budget of `syn/ppu.sdc` (50 ps of clock
  uncertainty on hold, minimum input delays from the ideal clock while the
  routed clock trees reach 170 to 250 ps), which makes every input bit of
  a wide unit need a hold buffer chain. Changing that budget is a
  constraint decision and has not been made.
  The second run of `ppu_dprs_pair` was already at -251 ps of setup before
  hold repair. Its die is sized by its pins and only 6% full, so its
  paths cross long wires.
- The header engine (`ppu_dprs_eng`, about 474,000 cells) and the
  realigner core (about 887,000 cells) are beyond the layout run. Only the
  engine's compaction network (`ppu_dprs_cmp`) and checksum update
  (`ppu_csum_upd`) and the realigner's pairing stage are laid out in their
  place.
- `ppu_dprs_cmp` misses WC setup by 21.5 ps when laid out alone. The path
  runs from its input `mark`, with a 600 ps input delay, through the
  512-bit prefix of the keep mask. Inside the engine that input comes
  straight from a register.
- The whole-block synthesis meets 333 MHz by only +5 ps by the layout
  estimate, on a checksum path of the deparser header engine, and by
  +83.4 ps with ideal clocks on the realigner's store write enables. 30,670
  nets are over the maximum slew before buffering. Routed timing of the realigner
  core is unknown.
- `ppu_cfg` checks commit and readback stages against the package's 12,
  not the top's `STAGES`, so at a reduced stage count a commit to a stage
  that is not built is accepted. No run uses a reduced count today.

Verification:

- The realigner check of `make formal` is bounded at 10 cycles, so only
  packets that leave in the first egress beat are checked whole. It pairs
  records and buffer packets one to one, so resynchronisation is not
  checked there, and it resets only at the start. A deeper run did not fit
  the time budget. The header queue is proved at a depth of 4, and its
  16-window wait bound follows from the same rule without a proof.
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
  because the model cannot predict which buffer data it pairs with, and
  top-level parity is tested on a TCAM word only, not on a short or wide
  action.
- The specification does not say whether a table parity detection is
  found at commit or at the first lookup, whether a return that pairing
  discards while carrying `drop` counts in DROPS, or how long pairing waits
  when the other stream is empty.
- `dprs_hdr` can miss its own capacity-error coverage goal on some seeds
  outside the list (Verilator seed 15), because its generator may produce
  no over-capacity packet.
- The padding of the realigner assumes that the minimum length fits one
  egress segment (60 of 64 bytes at full size). Nothing checks this at
  other sizes.
- The realigner scoreboard keeps its packet classes inside the checker
  module, and Verilator's file-name and unused-member warnings on them are
  waived in `rtl/lint.vlt`.
- Synthesis made 5,843 register bits constant by taking a power-up value
  for registers that no reset sets, which can hide an unknown value that
  the RTL would show in the gate-level runs.
