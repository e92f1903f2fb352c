# tarqeq-pfc

tarqeq-pfc is a fixed-latency particle-flow and PUPPI pile-up correlator for
one detector sector of a Level-1 trigger. It takes up to 108 tracks, 144
calorimeter clusters and 12 muons per event on eight AXI4-Stream links, links
them in six eta-phi regions, weights the neutral candidates with PUPPI and
returns up to 108 pT-sorted candidates per event on three streams. A new event
arrives every 48 cycles of the 320 MHz clock, and the first output word of
every event leaves exactly 133 cycles after its input header, whatever the
occupancy. The RTL is Verilog-2005, and ASAP7 is the reference flow.

```
 s_trk0..2  s_had0..1  s_em0..1  s_mu                         s_vtx
     |          |          |       |                             |
     v          v          v       v                             v
 +------------+   +-----------+   +---------+   +-------------+   +----------+   +------------+
 | tq_ingress |-->| tq_regbuf |-->| tq_link |-->| tq_vtxassoc |-->| tq_puppi |-->| tq_outsort |--> m_pf0..2
 +------------+   +-----------+   +---------+   +-------------+   +----------+   +------------+
       ^                ^              ^               ^                ^               ^
       +----------------+--------------+------ tq_ctrl ----------------+---------------+
                         frame, alignment, schedule, configuration banks, APB, status
```

## Features

- Eight object links and a vertex link without TREADY, framing and bunch-zero
  alignment checks per port, alignment on a selectable reference port.
- Routing into six regions with a 72 LSB overlap margin, including the phi
  wrap at +/-pi, and truncation that keeps the highest pT, with drop counts.
- Double-buffered region lists filled by one-cycle merges of sorted lanes.
- Linking over the full 330-pair hadronic matrix plus EM and muon pairs:
  muons, electrons through the resolution LUT, EM merging, photons and
  non-negative neutral residuals.
- Vertex association with two pending slots, a freeze on cycle 74 and a
  default vertex with a flag when none arrives.
- PUPPI with 81 pair engines, a log2 ROM and a piecewise-linear chi-square
  CDF, with central and forward parameter sets.
- pT ranking into 18 fixed slots per region with a fixed tie-break, in a
  fixed 48-beat output frame.
- APB4 register file with staged configuration, commit at the next orbit
  start, two snapshot banks selected by a per-event epoch, sticky errors and
  saturating counters. The C header is `sw/tq_pfc_regs.h`.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, link framing, words, output frame, resets, registers |
| `doc/spec.rst` | Design specification: arithmetic, schedule, tie-breaks |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/test_plan.rst` | Features and corner cases, their tests and cover points |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, shared header `tq_defs.vh`, file lists `*.f`, lint waivers |
| `dv/model/` | Python reference model (bit-accurate and double precision) and generator |
| `dv/unit/`, `dv/top/` | cocotb unit and top-level testbenches |
| `dv/sva/` | Bound SystemVerilog checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | Deliberate test bugs and the tests that catch them |
| `dv/tests/cases/` | Directed input cases written by `scripts/gen_cases.py` |
| `syn/` | OpenROAD flow configuration, constraints, report script |
| `sw/` | C register header, written by `scripts/gen_regs.py` |

## Running

The test command is:

```
make lint elab test formal mutants coverage
```

It needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and
Python 3.11 with cocotb 2.1, cocotbext-apb, NumPy and pytest. `.ci/run`
installs the Python packages and runs it. `make synth` and `make pnr` run the
ASAP7 flow and are not part of it.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on `rtl/tq_pfc.f`, waivers in `rtl/tq_pfc.vlt` |
| `make elab` | Yosys reads the design and fails on a latch, loop, driver conflict or memory |
| `make test` | Model self-checks, unit benches and the three top-level test modules |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` on a copy of the RTL |
| `make coverage` | Every bench again with coverage, line and branch figures per file |
| `make synth` | Full-size synthesis and slow-corner timing on ASAP7 |

## Measured results

The figures below were measured on the current RTL by the make target named
in each row.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, input header to output header | Constant, at most 192 cycles | 133 cycles for every event of every top-level test | `make test` |
| Fixed latency, formal | Proved | Scheduler: every header followed by each strobe and the output header at fixed offsets, unbounded (k-induction). Output header beat one cycle after its request, unbounded | `make formal` |
| Throughput | One event every 48 cycles at full occupancy, none dropped | 20 back-to-back events with all eight links at 47 beats, 20 frames | `make test` |
| Candidate bit-match | pT, eta, phi and ID equal to the bit-accurate model | Every output beat of 33 top-level tests equal | `make test` |
| PUPPI weight error, mean | At most 1/64 | 0.077/64 over 4871 neutrals, 0.311/64 over the 602 emitted | `make test` |
| PUPPI weight error, 99% | Within 2/64 | 100% within 2/64, largest 1.149/64 | `make test` |
| tq_outsort no loss, no duplication | Proved at small sizes | 5 candidates, 3 slots, unbounded (k-induction) | `make formal` |
| Line coverage | 90% | 100.0% (1283 of 1283) | `make coverage` |
| Branch coverage | 90% | 99.4% (4063 of 4088) | `make coverage` |
| Mutants | Caught, at most two waived | 34 rows: 28 caught, 1 proved equivalent, 2 waived, 3 retired with their lines gone | `make mutants` |
| Cells | | 646,220 | `make synth` |
| Flip-flops | | 89,475 | `make synth` |
| Worst setup slack at 320 MHz, slow corner | Not negative | +1507.5 ps, before placement, data paths only | `make synth` |

The synthesis figures per unit are listed below (`make synth`).

| Unit | Cells | Flip-flops | Worst slack, ps |
|---|---|---|---|
| tq_ctrl | 16,320 | 2,998 | 1616.1 |
| tq_ingress | 11,585 | 3,061 | 1733.3 |
| tq_regbuf | 158,540 | 26,759 | 2325.4 |
| tq_link | 160,685 | 17,810 | 1856.3 |
| tq_vtxassoc | 20,244 | 4,915 | 1897.2 |
| tq_puppi | 228,403 | 26,967 | 1507.5 |
| tq_outsort | 50,443 | 6,965 | 2121.5 |

## Known issues

- The layout (`make pnr`) has not been run. Its configuration builds the
  RTL at reduced capacities, and the units have not been simulated at those
  sizes, so neither routing, hold slack, the fast corner nor the timing of
  the reset nets is known.
- Timing is from synthesis only. The resets are not buffered before
  placement, so only data paths were timed.
- The synthesized netlist has not been simulated at gate level.
- The block is about 646,000 cells, above the architecture's estimate of
  roughly 290,000. tq_puppi (228,000) and tq_regbuf (159,000) are the
  largest. Review notes that were not acted on: tq_link and tq_vtxassoc each
  keep a copy of a region bundle that their source already holds steady
  (about 4,400 flip-flops), the 44 muon pair engines could share the idle EM
  engines, and several units copy configuration tables that the banks
  already hold.
- Two mutants are waived: m12 and m23 change the reset value of a register
  whose value is overwritten before any output can see it. Neither was
  proved equivalent.
- The fixed-latency proof covers tq_ctrl's scheduler and the output header
  beat of tq_outsort. The latency of the whole block rests on these proofs
  together with the bound checkers and the top-level tests, not on one
  proof of the whole design.
