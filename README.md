# Andesite-PPU

Andesite-PPU is a programmable packet parser and deparser for one 400 GbE
port group. It takes the 2,048-bit segmented MAC client bus, parses the
first 256 bytes of every packet in two 12-stage lanes into a 4,096-bit
packet header vector (PHV), and rebuilds each packet from the PHV returned
by the match-action pipeline and the packet held in an external buffer. One
333 MHz clock drives the whole block, with ASAP7 as the reference PDK.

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
| `rtl/` | SystemVerilog design, `ppu.f` lists the whole block |
| `dv/` | Unit testbenches, the top-level testbench, the reference model and table loader (`dv/lib`), the scapy packet generator (`dv/gen`) |
| `doc/` | `interface.rst` (ports, formats, registers, rules), `architecture.rst`, `design_review.rst` |
| `syn/` | Timing constraints and per-unit synthesis lists |
| `sw/` | C register header |
| `tools/` | Tool commands, the synthesis script and their versions (`tools/README.rst`) |

## Running

Test command: `make lint test elab coverage formal mutants`

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/ppu.f`, waivers with reasons in `rtl/lint.vlt` |
| `make test` | Every test of `dv/tests.list` on its seeds, closing with `N passed, M failed` |
| `make elab` | Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make synth` | Synthesis of the whole block at the slow corner (not part of CI) |
| `make synth-unit UNIT=name` | Synthesis of one unit at the slow corner (not part of CI) |

`.ci/run` installs what the checks need and runs the test command above.
Tools and versions are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Lane entry to PHV valid | one constant, at most 56 cycles | 55 cycles on every packet and error path | `make test` (`top_smoke`, `top_errors`, `lane`) |
| Receive SOP beat to PHV valid at line rate | at most 72 cycles | 60 to 61 cycles (64-byte frames), at most 67 in the other tests | `make test` (`top_line64`, `top_mix`) |
| Header queue overflow, 20,000 64-byte frames at 595.2 Mpps | 0, every PHV delivered | 0, 20,000 PHVs | `make test` (`top_line64`) |
| Header queue overflow, 20,000-packet mix at 400 Gb/s | 0, every PHV delivered | 0, 20,000 PHVs | `make test` (`top_mix`) |
| Return accepted to first egress segment | at most 32 cycles | 23 cycles | `make test` (`top_smoke`) |
| Egress utilisation, ready paced at 400 Gb/s, 64 bytes inserted or removed | 400 Gb/s held | 1.00 | `make test` (`rlgn`, `top_mix`) |
| Whole block at 333 MHz, ASAP7 slow corner | 3.0 ns met | met, worst slack +190.8 ps by ideal clocks, +18 ps by the layout estimate | `make synth` |
| Stage loop paths (c0 shift, c2 match, c3 next offset) | 3.0 ns met | +829.6, +398.2 and +694.7 ps | `make synth` |
| Size | none | 3,970,690 cells, 905,127 registers, 726,151 um2 including 206 RAM macros | `make synth` |

The latency and rate figures are printed by the tests named. The synthesis
figures are from the synthesis tool's own timing before placement, with the
constraints in `syn/ppu.sdc`. Hold timing is not checked before layout.

## Known issues

- The mix test draws 90% of its frames at 64 bytes to keep its run time
  near five minutes, so jumbo frames are a small share of it.
- The header-queue checker (`ppu_hq_chk`) is bound only in the unit
  testbench, because it reads an internal count of the queue.
- Inner VLAN removal inside a tunnel is not tested, because the tunnel
  graph has no inner VLAN.
- The formal byte-conservation proof of the realigner and the ordering
  proof of the header queue are not written yet. Coverage measurement and
  mutation tests are not built yet.
- `make pnr` (layout and equivalence) is not built yet, so hold timing and
  routed timing are unknown.
- The top-level testbench runs under Verilator only with a hand build at
  `-O0`, because the default optimised build took longer than the runner's
  build limit.
