# tarqeq-pfc

tarqeq-pfc holds three fixed-latency blocks for one detector sector of a
Level-1 trigger, each with its own top level, on one 320 MHz clock. The RTL is
Verilog-2005, and ASAP7 is the reference flow.

- tq_pfc is a particle-flow and PUPPI pile-up correlator. It
  takes up to 108 tracks, 144 calorimeter clusters and 12 muons per event on
  eight AXI4-Stream links, links them in six eta-phi regions, weights the
  neutral candidates with PUPPI and returns up to 108 pT-sorted candidates per
  event on three streams, 133 cycles after the event's input header.
- tq_jetmet is a seeded-cone jet and missing-energy finder over tq_pfc's three
  output streams, or any source that sends the same frame. It returns up to 12
  jets, px, py, the missing-energy magnitude and angle and sumET per event on
  one stream, 150 cycles after the event's input header.
- tq_pvfind is a primary-vertex finder over tq_pfc's three track links. It
  fills a pT-weighted z0 histogram of 256 bins per event, finds the window of
  W bins with the largest sum and sends the pT-weighted mean z0 as one vertex
  word, 63 cycles after the event's input header, on a stream that can drive
  tq_pfc's vertex link.

All three take a new event every 48 cycles, never apply backpressure, and keep the
same latency to the cycle for every event, whatever the occupancy.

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

 s_pf0..2
     |
     v
 +---------------+   fill bank   +------------------------+   +---------------+
 | tq_jm_ingress |-------------->| tq_jm_cone, 2 engines  |-->| tq_jm_outsort |--> m_jet
 +---------------+               +------------------------+   +---------------+
         |                                                            ^
         +----------------------> tq_jm_met -------------------------+
         ^                            ^                  ^            ^
         +----------------------------+--- tq_jm_ctrl ---+------------+
                        alignment, counters, schedule, banks, APB, status

 s_trk0..2
     |
     v
 +---------------+  lanes  +------------+  search copy  +------------+
 | tq_pv_ingress |-------->| tq_pv_hist |-------------->| tq_pv_peak |--> m_vtx
 +---------------+         +------------+               +------------+
         ^                       ^                            ^
         +-----------------------+------- tq_pv_ctrl ---------+
                      alignment, counters, schedule, banks, APB, status
```

## Features

tq_pfc:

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
  start, two snapshot banks selected by a per-event epoch, sticky errors,
  saturating counters and a VERSION register that reads 1.0. The C header is
  `sw/tq_pfc_regs.h`.

tq_jetmet:

- Frame checks on the three candidate streams, a faulty beat taken as a null
  word, alignment on the first orbit-start header of s_pf0, and free-running
  event, BX and orbit counters that give every output header its fields.
- Two seeded-cone engines alternating by event parity, 12 iterations per
  event in a 7-cycle loop, each with its own copy of the candidate bank.
  The seed search carries a valid bit, so empty or claimed slots never seed.
- Saturating 16-bit jet pT sums, a truncation flag when a seed is left after
  the 12th iteration, and jets ranked by pT with the iteration as tie-break.
- px, py and sumET from a generated quarter-wave cos and sin table, and the
  magnitude and angle of the missing-energy vector from a 16-stage CORDIC.
- APB4 register file with the staging, commit, snapshot and status rules of
  tq_pfc, ID, LATENCY and VERSION registers. The C header is
  `sw/tq_jetmet_regs.h`.

tq_pvfind:

- tq_pfc's framing checks on the three track links, alignment on the first
  orbit-start header of the link REF_PORT selects, and free-running event,
  BX and orbit counters. Each event's BX is latched on its header cycle and
  carried to its word.
- Track selection by pT and eta, weights capped at PT_MAX, and a same-bin
  merge so that each bin takes at most one increment per cycle.
- A fill histogram and a search copy of 256 bins of 22 bits in flip-flops,
  the copy taken on a fixed cycle while the fill restarts from that cycle's
  increment.
- Window sums over 1 to 4 bins from shared pair sums, a maximum tree at two
  levels per cycle with the lower bin winning a tie, and z0 from four
  restoring compare-and-subtract steps, equal to the double-precision value.
- APB4 register file with tq_pfc's staging, commit, snapshot and status
  rules, built on tq_pfc's status counter, configuration banks and strobe
  modules, which tq_jetmet now uses too. The C header is
  `sw/tq_pvfind_regs.h`.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | tq_pfc ports, link framing, words, output frame, resets, registers |
| `doc/spec.rst` | tq_pfc design specification: arithmetic, schedule, tie-breaks |
| `doc/test_plan.rst` | tq_pfc features and corner cases, their tests and cover points |
| `doc/jetmet_interface.rst` | tq_jetmet ports, frames, words, resets, registers |
| `doc/jetmet_spec.rst` | tq_jetmet design specification: arithmetic, schedule, tie-breaks |
| `doc/jetmet_test_plan.rst` | tq_jetmet features and corner cases, their tests and cover points |
| `doc/pvfind_interface.rst` | tq_pvfind ports, link framing, vertex word, resets, registers |
| `doc/pvfind_spec.rst` | tq_pvfind design specification: arithmetic, schedule, tie-breaks |
| `doc/pvfind_test_plan.rst` | tq_pvfind features and corner cases, their tests and the chained test |
| `doc/design_review.rst` | Review findings of the three blocks and the tests that cover them |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, shared headers `tq_defs.vh`, `tq_jm_defs.vh` and `tq_pv_defs.vh`, file lists `*.f`, lint waivers |
| `dv/model/` | Python reference models `tqmodel`, `jmmodel` and `pvmodel` (bit-accurate and double precision) and generators |
| `dv/unit/`, `dv/top/`, `dv/top_jm/`, `dv/top_pv/` | cocotb unit benches, the top-level benches of each block, the chained bench of the three blocks |
| `dv/sva/` | Bound SystemVerilog checkers and cover points |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | Deliberate test bugs, the tests that catch them and equivalence proofs |
| `dv/gates/` | Gate-level tests of the synthesized netlists |
| `dv/tests/cases/` | Directed input cases written by `scripts/gen_cases.py` |
| `syn/` | OpenROAD flow configuration and constraints per block, report script |
| `sw/` | C register headers, written by `scripts/gen_regs.py` |

## Running

The test command is:

```
make lint elab test formal mutants coverage
```

It needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and
Python 3.11 with cocotb 2.1, cocotbext-apb, NumPy and pytest. `.ci/run`
installs the Python packages and ccache and runs it with one make job server
of as many slots as the machine has cores (`TQ_JOBS` sets another number),
shared by the targets and by the benches, proofs and mutants inside them.
The C++ builds of the benches take their jobs from the same server and are
cached in `build/ccache` when ccache is installed. At the end `.ci/run`
prints each target's wall time and the CPU time of the whole run.
`make synth`, `make pnr` and `make gates` run the ASAP7 flow and are not
part of it.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on `rtl/tq_pfc.f`, `rtl/tq_jetmet.f` and `rtl/tq_pvfind.f`, waivers in `rtl/*.vlt` |
| `make elab` | Yosys reads each block and fails on a latch, loop, driver conflict or memory |
| `make test` | Model self-checks, unit benches, top-level benches of the three blocks at full and layout sizes, the chained bench, with each bench's wall and CPU time. The unit and full-size benches are built with coverage and keep their data for `make coverage` |
| `make formal` | SymbiYosys proofs in `dv/formal/` and the equivalence proofs in `dv/mutants/equivalence/` |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` on a copy of the RTL |
| `make coverage` | Line and branch figures per block and the named cover points, merged from the data `make test` left on the same sources. A bench whose data is missing or older than the sources runs first. The layout-size benches and the chained bench are not counted |
| `make synth BLOCK=...` | Full-size synthesis and slow-corner timing on ASAP7 |
| `make pnr BLOCK=... UNIT=... SIZE=...` | Layout at a set of layout sizes (`SIZE`, `reduced` unless given), one unit's module when `UNIT` is given |
| `make gates BLOCK=...` | Synthesis at the layout sizes, reset from X and one top-level test on the netlist in Icarus |

## Measured results

`.ci/run` from a fresh clone with an empty HOME, under `/usr/bin/time -v`,
took 14.9 minutes of wall time on an 8-core machine and 108.9 minutes of
CPU time (6,128.9 s user and 402.2 s system), with no layout running. In
wall time by target: lint 31.0 s, elab 25.0 s, test 14.3 min, formal 4.0
min, mutants 11.5 min and coverage 1.6 s, the last reporting from the data
that make test left. The benches took 76.7 of the 108.9 CPU-minutes (make
test prints each bench's CPU time), tb_chain 970.9 s and tb_top 929.5 s the
largest. An earlier run on the same machine, before the chained bench
gained its nine-stage case, took 89.5 CPU-minutes and 11.9 minutes of wall
time, with tb_top at 709.9 s, so the figures vary by about a fifth from run
to run. Two later runs, with two layouts sharing the cores, took 27.9 and
34.2 minutes of wall time and 120.0 and 135.4 CPU-minutes, the first on the
RTL and tests of the run above and the second after mutant m73 was added
(7,709.0 s user and 417.8 s system). A run with mutant m74 and one layout
sharing the cores took 22.4 minutes and 93.0 CPU-minutes (5,168.0 s user
and 413.9 s system). The run of the release tree, with six job slots
(`TQ_JOBS=6`) beside the tq_puppi layout and two full-size syntheses, took
32.5 minutes and 113.3 CPU-minutes (6,428.1 s user and 370.5 s system), and
left 1.8 GB in `build/`. A run of the current tests with four job slots
(`TQ_JOBS=4`) beside two layouts took 25.9 minutes and 84.7 CPU-minutes
(4,797.7 s user and 282.6 s system), and left 1.8 GB in `build/`. On a
two-core machine the same work needs at least about 55 minutes of wall
time. That was not measured.

The run with mutant m74 held at most 2.5 GB in its clone (sampled every
20 s) and left 1.8 GB in `build/`, which `.ci/run` prints at the end with
the free disk at the start. The benches delete their precompiled headers
once the build is done, and `make mutants` deletes a killed row's build.
Before that a run left 13 GB in `build/`, and on a machine with less free
disk make test stopped with no space left on the device.

The figures below were measured on the current RTL by the make target named
in each row, unless a row says otherwise.

### tq_pfc

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, input header to output header | Constant, at most 192 cycles | 133 cycles for every event of every top-level test, at full size and at the layout capacities | `make test` |
| Fixed latency, formal | Proved | Scheduler: every header followed by each strobe and the output header at fixed offsets, unbounded (k-induction). Output header beat one cycle after its request, unbounded | `make formal` |
| Throughput | One event every 48 cycles at full occupancy, none dropped | 20 back-to-back events with all eight links at 47 beats, 20 frames | `make test` |
| Candidate bit-match | pT, eta, phi and ID equal to the bit-accurate model | Every output beat of the 34 full-size top-level tests and of the 5 layout-capacity tests at each of the two layout sets equal | `make test` |
| PUPPI weight error, mean | At most 1/64 | 0.077/64 over 4871 neutrals, 0.311/64 over the 602 emitted | `make test` |
| PUPPI weight error, 99% | Within 2/64 | 100% within 2/64, largest 1.149/64 | `make test` |
| tq_outsort no loss, no duplication | Proved at small sizes | 5 candidates, 3 slots, unbounded (k-induction) | `make formal` |
| Line coverage | 90% | 100.0% (1288 of 1288, the shared control modules included), and all 26 cover points of tq_pfc_cover hit | `make coverage` |
| Branch coverage | 90% | 99.2% (4436 of 4474) | `make coverage` |
| Mutants | Caught, at most two waived | 35 rows: 29 caught (m69, in the configuration bank that tq_jetmet and tq_pvfind share, among them), 3 proved equivalent (m12 and m23 by SymbiYosys at the product size, m34 by eqy at 5 candidates in 2 steps of 3), 3 retired with their lines gone, none waived | `make mutants`, `make formal` |
| Gate level, layout capacities | One top-level test, reset from X | 148,362-cell netlist in Icarus: control outputs known on all 239 cycles after reset, 4 events with 1005 beats equal to the model, latency 133 | `make gates` |

Synthesis at full size (`make synth`), ASAP7 slow corner at 320 MHz, before
placement with the resets left untimed. The last column is from the same
target on the RTL before the release, when tq_vtxassoc and tq_link still
copied region records and link tables (646,220 cells, 89,475 flip-flops,
worst slack +1507.5 ps).

| Unit | Cells | Flip-flops | Area, um2 | Worst slack, ps | Area before, um2 |
|---|---|---|---|---|---|
| tq_ctrl | 16,285 | 2,998 | 2,320.6 | 1596.9 | 2,318.9 |
| tq_ingress | 11,879 | 3,061 | 2,079.0 | 1783.4 | 2,050.8 |
| tq_regbuf | 158,922 | 26,759 | 23,881.1 | 2335.3 | 23,829.8 |
| tq_link | 159,200 | 17,193 | 20,465.5 | 1867.1 | 20,676.3 |
| tq_vtxassoc | 12,282 | 2,568 | 1,868.4 | 1874.9 | 3,215.1 |
| tq_puppi | 227,737 | 26,967 | 30,296.0 | 1579.2 | 30,332.2 |
| tq_outsort | 50,185 | 6,965 | 7,115.8 | 2141.7 | 7,143.2 |
| Total | 636,490 | 86,511 | 88,026.4 | 1579.2 | 89,566.3 |

Layout (`make pnr UNIT=... SIZE=...`) is run unit by unit, because the whole
block at reduced capacities synthesizes to about 148,000 cells.
`syn/tq_pfc/config.mk` holds two sets of layout capacities: `reduced`, with
4 tracks and 4 charged slots, 2 hadronic and 2 EM clusters, 1 muon and 4
neutral slots per region, and `small`, with 2, 2, 1, 1, 1 and 2. Every unit
is laid out at the reduced set, where tq_puppi is 52,367 cells before
placement. The layout-capacity top-level test (`tb_reduced`) runs at both
sets, and `make gates` at the reduced set. Sign-off is every net routed, no
router DRC violation, and no negative setup or hold slack at the WC and BC
corners, with minimum and maximum delays on every port.

The port delays of every layout follow one rule for all units of the three
blocks (`syn/constraint.sdc` and `syn/port_delays.tcl`). A port faces a
flip-flop of a neighbour on the same clock tree, so its launch and capture
edge is a clock arrival on the design's own tree, and the 625 ps maximum
and 50 ps minimum budgets are kept beyond that edge. Before the tree is
built the edge is the ideal one. Each timing repair after the tree is built
measures the clock arrival of every register at WC and at BC, and refers
the port delays (`-reference_pin`) to the clock pin of the register that
lies nearest the mean arrival of its corner's registers at both corners.
STA takes that pin's arrival at each corner from the corner's own tree, so
each corner is checked against its own edge, and at sign-off the edge is
the pin's arrival on the routed tree. The clock, its uncertainty and the
budgets are unchanged, and no path has an exception.

Hold repair (`syn/repair_limit.tcl`) sees the ports as sign-off does, with
the 20 ps hold margin of every other path. The extracted tree after
detailed routing was 12 to 36 ps faster than its estimate at global
routing in the layouts run under the rule, and the reference edge moved
with it: `make pnr` reports the edge and the routed tree's mean at each
corner, and they differ by 2.0 ps at most. The table below gives each
unit's latest layout, the port rule it ran under and, for the rule, the
edge at WC and BC.

| Unit | Port rule | Cells, tap cells included | Area, um2 | Setup WC / BC, ps | Hold WC / BC, ps | Port edge WC / BC, ps | Router DRC | Unrouted nets | Result |
|---|---|---|---|---|---|---|---|---|---|
| tq_ctrl | Averaged edge | 23,288 | 2,888.4 | +896.4 / +1545.6 | +42.9 / +16.7 | - | 0 | 0 of 22,392 | Met under the averaged edge only |
| tq_ingress | Averaged edge | 23,394 | 2,943.4 | +1207.0 / +1807.4 | +36.4 / +9.5 | - | 0 | 0 of 22,466 | Met under the averaged edge only |
| tq_regbuf | Averaged edge | 36,687 | 4,734.7 | +1415.4 / +1827.1 | +44.3 / +16.5 | - | 0 | 0 of 37,116 | Met under the averaged edge only |
| tq_link | Averaged edge | 34,952 | 4,240.4 | +1447.7 / +1930.0 | +36.8 / +14.8 | - | 0 | 0 of 34,353 | Met under the averaged edge only |
| tq_vtxassoc | Reference pin | 5,524 | 619.3 | +1302.6 / +1929.0 | +50.6 / +19.1 | 123.4 / 70.6 | 0 | 0 of 5,381 | Met |
| tq_puppi | Averaged edge | 69,281 | 8,697.0 | +1354.7 / +1998.1 | +47.4 / +14.3 | - | 0 | 0 of 67,494 | Met under the averaged edge only |
| tq_outsort | Averaged edge | 15,915 | 2,109.0 | +1378.4 / +1877.1 | +39.0 / +15.1 | - | 0 | 0 of 15,550 | Met under the averaged edge only |

The layouts under the averaged edge were run with an earlier form of the
flow. It took one edge for both corners, the mean over the registers of the
midpoint between each one's earliest arrival (at BC) and latest arrival (at
WC), and its hold repair saw every output port 30 ps more strictly than
sign-off. Against the rule, that edge is later than the BC tree and earlier
than the WC tree by half the difference of the two trees' means, which is
53 to 95 ps in the layouts run under the rule. Input hold at BC and output
hold at WC were therefore checked about 27 to 48 ps less strictly than the
rule asks, and so were input setup at WC and output setup at BC. That is
more than the worst hold slack of those layouts at BC (+9.5 to +16.7 ps)
and about as much as at WC (+36.4 to +47.4 ps), so they do not show
sign-off under the rule. tq_puppi's layout at the reduced set took about 95
minutes on 8 cores, and detailed routing peaked at 18.9 GB of memory.

### tq_jetmet

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Latency L_J, input header to output header | Constant, at most 192 cycles | 150 cycles for every event of every top-level test, equal to the LATENCY register | `make test` |
| Chain latency | | 283 cycles (133 + 150) for every event, jets and missing energy equal to the two models in series | `make test` |
| Fixed latency, formal | Proved | Scheduler: every aligned header followed by each strobe and the output status cycle at fixed offsets, none otherwise, unbounded (k-induction) | `make formal` |
| No candidate in two jets | Proved at small size | 6 slots, 3 jets, unbounded (k-induction) | `make formal` |
| Throughput | One event every 48 cycles with all 108 candidates, none dropped | 20 back-to-back full events, 20 frames | `make test` |
| Output bit-match | Equal to the bit-accurate model | Every output beat of the 41 full-size and 4 layout-size top-level tests equal | `make test` |
| Missing energy against double precision | Magnitude within 1% + 1 LSB, angle within 2 LSB, when at least 10 GeV | 44 pile-up-like events of at least 10 GeV: 100% within, worst magnitude error 0.711 LSB, worst angle error 0.591 LSB | `make test` |
| Line coverage | 90% | 99.0% (978 of 988), and all 44 cover points of tq_jetmet_cover hit | `make coverage` |
| Branch coverage | 90% | 98.5% (2374 of 2411) | `make coverage` |
| Mutants | Caught, at most two waived | 14 rows: 11 caught, 1 proved equivalent by SymbiYosys (m45), 2 retired with their lines gone when the control modules were shared (m35, m36), none waived | `make mutants`, `make formal` |
| Gate level, layout sizes | One top-level test, reset from X | 79,539-cell netlist in Icarus: every output known on all 346 cycles after reset, 6 events with 538 beats equal to the model, latency 150 | `make gates BLOCK=tq_jetmet` |

Synthesis at full size (`make synth BLOCK=tq_jetmet`), ASAP7 slow corner at
320 MHz, before placement with the resets left untimed, on the current RTL
with tq_jm_ctrl on the shared control modules.

| Unit | Cells | Flip-flops | Area, um2 | Worst slack, ps |
|---|---|---|---|---|
| tq_jm_ctrl | 5,750 | 928 | 801.0 | 1877.4 |
| tq_jm_ingress | 14,641 | 4,459 | 2,504.7 | 2403.1 |
| tq_jm_cone | 272,968 | 16,192 | 32,783.2 | 1699.0 |
| tq_jm_met | 33,754 | 2,983 | 4,409.3 | 1681.9 |
| tq_jm_outsort | 14,837 | 1,623 | 2,042.1 | 2497.1 |
| Total | 341,950 | 26,185 | 42,540.2 | 1681.9 |

Layout (`make pnr BLOCK=tq_jetmet UNIT=...`) is run unit by unit at the
layout sizes, 2 ranks per region and 4 jets per event (`TQ_SIZE=reduced` in
`syn/tq_jetmet/config.mk`), the sizes of the layout-size top-level test
(`tb_jm_reduced`) and of `make gates BLOCK=tq_jetmet`. The whole block is
79,539 cells there, and tq_jm_cone 34,530 before placement. Sign-off and
port rule are those of tq_pfc, and every unit meets sign-off.

| Unit | Port rule | Cells, tap cells included | Area, um2 | Setup WC / BC, ps | Hold WC / BC, ps | Port edge WC / BC, ps | Router DRC | Unrouted nets | Result |
|---|---|---|---|---|---|---|---|---|---|
| tq_jm_ctrl | Reference pin | 6,994 | 898.3 | +1405.2 / +1631.6 | +47.8 / +17.8 | 127.7 / 70.5 | 0 | 0 of 6,786 | Met |
| tq_jm_ingress | Reference pin | 4,903 | 596.8 | +1847.5 / +2177.4 | +39.4 / +17.2 | 140.3 / 71.8 | 0 | 0 of 4,808 | Met |
| tq_jm_cone | Reference pin | 38,235 | 4,485.4 | +1231.7 / +1520.9 | +47.7 / +16.1 | 179.8 / 106.4 | 0 | 0 of 37,093 | Met |
| tq_jm_met | Reference pin | 37,184 | 4,685.6 | +1471.9 / +2175.8 | +43.8 / +15.0 | 216.4 / 128.5 | 0 | 0 of 35,555 | Met |
| tq_jm_outsort | Reference pin | 4,753 | 604.8 | +1793.0 / +2146.8 | +45.0 / +17.6 | 136.0 / 69.5 | 0 | 0 of 4,755 | Met |

### tq_pvfind

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Latency L_V, input header to vertex word | Constant, at most 68 cycles | 63 cycles for every event of every full-size top-level test, 64 at the layout size (32 bins), each equal to the LATENCY register of its build | `make test` |
| Chain latency | Word on tq_pfc's vertex link by cycle 72 | Word seen on tq_pfc's vertex link on cycle 67 through four register stages, and on cycle 72 through nine with every event's word used and VTX_MISS clear. tq_pfc 133 and tq_jetmet 150 behind it, every output of the three blocks equal to the three models in series | `make test` (`tb_chain`) |
| Fixed latency, formal | Proved | Scheduler: every aligned header followed by the copy and peak strobes at their offsets with the event's tag, none otherwise, unbounded (k-induction) | `make formal` |
| Histogram total at the copy | Proved at a small bin count | 4 bins, unbounded (k-induction): each cycle's lane weights spread over the bins without loss, every fill and search bin equal to a reference that adds every matching lane across the copy and restart, and the search total equal to the reference total. The running-total form is a bound assertion in simulation | `make formal`, `make test` |
| Throughput | One event every 48 cycles with all three links at 47 beats, none dropped | 20 back-to-back full events, 20 words | `make test` |
| Vertex word bit-match | Equal to the bit-accurate model, z0 equal to the double-precision value | Every m_vtx cycle of the 26 full-size, 6 layout-size and 4 chained top-level tests equal (the fifth chained case holds tq_pvfind in reset); z0 equal to the rounded double-precision mean on 3,200 random windows of the model test and on every word of the peak bench | `make test` |
| Vertex found within 20 LSB of the true primary vertex | Reported, no target | Full size: 40 of 40 pile-up events and 20 of 20 full events, none without a word; chain: 30 of 30. Layout size (32 bins of 32 LSB): 31 of 40 and 11 of 20 | `make test` |
| Line coverage | 90% | 100.0% (341 of 341), and all 41 cover points of tq_pvfind_cover hit | `make coverage` |
| Branch coverage | 90% | 100.0% (834 of 834) | `make coverage` |
| Mutants | Caught, at most two waived | 25 rows in five draws, each committed before its first run (12 over the four units, 8 over tq_pv_hist and tq_pv_peak's submodules, 3 more over the submodules the second draw missed, 1 more in tq_pv_peak_max, 1 more in tq_pv_peak_div): 21 caught, 3 retired as sources that do not build (m65, m67, m71), 1 waived (m54, an out-of-range select that reads as zero in two-state simulation and that lint refuses) | `make mutants` |
| Gate level, layout size | One top-level test, reset from X | 39,312-cell netlist in Icarus: m_vtx, pready and pslverr known on all 164 cycles after reset, an aligning header and an ID read on the first cycle after it, 7 events with 414 m_vtx cycles equal to the model, latency 64 | `make gates BLOCK=tq_pvfind` |

Synthesis at full size (`make synth BLOCK=tq_pvfind`), ASAP7 slow corner at
320 MHz, before placement with the resets left untimed. The worst path is
the epoch select of tq_pv_peak fanned out to the 256 window sums.

| Unit | Cells | Flip-flops | Area, um2 | Worst slack, ps |
|---|---|---|---|---|
| tq_pv_ctrl | 4,345 | 737 | 615.1 | 1900.3 |
| tq_pv_ingress | 1,584 | 266 | 233.9 | 1967.3 |
| tq_pv_hist | 77,546 | 11,264 | 10,927.6 | 2044.0 |
| tq_pv_peak | 172,619 | 14,747 | 21,604.4 | 1770.8 |
| Total | 256,094 | 27,014 | 33,381.0 | 1770.8 |

Layout (`make pnr BLOCK=tq_pvfind`) is of the whole block at 32 bins of 32
z0 LSB (`TQ_SIZE=reduced` in `syn/tq_pvfind/config.mk`), the size of the
layout-size top-level test (`tb_pv_reduced`) and of `make gates
BLOCK=tq_pvfind`, 39,312 cells before placement, under tq_pfc's sign-off
and port rule. It meets sign-off.

| Block | Port rule | Cells, tap cells included | Area, um2 | Setup WC / BC, ps | Hold WC / BC, ps | Port edge WC / BC, ps | Router DRC | Unrouted nets | Result |
|---|---|---|---|---|---|---|---|---|---|
| tq_pvfind, 32 bins | Reference pin | 43,451 | 5,697.3 | +1224.4 / +1699.2 | +54.9 / +13.8 | 229.2 / 138.6 | 0 | 0 of 41,643 | Met |

The tree measured a mean insertion delay of 310.8 ps at WC and 211.6 ps at
BC when it was built, where hold repair fixed 2,252 endpoints with 4,160
buffers, and 265.6 and 170.6 ps at global routing, where it fixed 35 with
35. The routed tree's means are 230.0 and 139.2 ps, 0.8 and 0.6 ps from the
reference edge. The run took 78 minutes on 8 cores beside other layouts,
and detailed routing peaked at 14.9 GB of memory.

## Known issues

tq_pfc:

- tq_ctrl, tq_ingress, tq_regbuf, tq_link, tq_puppi and tq_outsort have
  layouts under the averaged edge only, whose checks of input hold at BC
  and output hold at WC were about 27 to 48 ps looser than the port rule,
  so sign-off under the rule is not shown for them. They were not rerun
  under the rule in the time available. tq_vtxassoc was, and meets
  sign-off under it.
- Layout is of each unit alone at the reduced set, not of the whole
  block, which is about 148,000 cells there. The release rests on the
  reduced set for every unit, tq_puppi included.
- Timing of the full-size block is from synthesis only, before placement,
  with the resets untimed. The units laid out at the layout capacities time
  the resets after buffering.
- The block is about 636,000 cells at full size, well above the
  architecture's estimate of roughly 290,000. tq_puppi (228,000) and
  tq_regbuf (159,000) are the largest. The copies that were kept, and why,
  are stated in the design specification.
- The fixed-latency proof covers tq_ctrl's scheduler and the output header
  beat of tq_outsort. The latency of the whole block rests on these proofs
  together with the bound checkers and the top-level tests, not on one proof
  of the whole design.
- The gate-level tests simulate the netlist without delays, so they check the
  synthesized logic and its reset from X, not timing.

tq_jetmet:

- The layout sizes keep 2 of the 18 ranks per region, so the laid-out cone
  engines hold 12 candidates where the full size holds 108.
- The block is 341,950 cells at full size. Each cone engine is about 137,000
  cells against the architecture's estimate of 55,000, most of it in the 108
  cone tests of the loop, and tq_jm_met is about 34,000 against 20,000.
- Timing of the full-size block is from synthesis only, before placement,
  with the resets untimed. The units laid out at the layout sizes time the
  resets after buffering.
- The no-double-claim proof is at 6 slots and 3 jets. The exact distance
  test and the pT sums are checked in simulation only.
- Counter saturation at 2^32 - 1 is tested by preloading a counter in the
  unit bench, not at the top level.
- The fourteen tq_jetmet mutant rows were drawn and appended to the table
  before any run, but the table was committed after the first runs had
  filled in their tests and statuses. The drawn lines and faults were not
  changed by those runs.

tq_pvfind:

- The block is 256,094 cells at full size against the plan's 140,000 to
  180,000, most of it in tq_pv_peak (172,619), whose window sums, maximum
  tree and the three 256-way bin fetches are all flip-flop and mux logic. At
  the layout size it is 39,312 cells before placement against 25,000 to
  31,000.
- L_V is 63 at full size and 64 at the layout size, because the maximum
  tree there is one cycle shorter and the quotient of 32-LSB bins takes two
  more steps. The LATENCY register gives the value of each build.
- The histogram proof is split into three lemmas, each proved by
  k-induction at 4 bins, because a running total of the lane weights checked
  against the sum of the bins did not finish in any of the solvers tried.
  That running-total form is checked as a bound assertion in simulation.
- Mutant m54 is waived: it reads one bin past the search copy, which
  Verilator returns as zero, the value of the product's edge branch, so no
  simulation can tell the two apart. Verilator -Wall refuses the mutant
  source (SELRANGE).
- Counter saturation at 2^32 - 1 is tested on the shared status counter
  alone, not at the top level.
- The three register files (tq_ctrl_regs, tq_jm_ctrl_regs and
  tq_pv_ctrl_regs) each keep their own APB access phase, and the status and
  frame modules stay per block, because their counter lists, register maps
  and alignment rules differ. The status counter, configuration banks and
  strobe are shared.
- Two of the five rows in tq_pv_peak_div (m65, m67) change the condition
  of a generate block that later steps refer to by name, so neither
  builds. The divider has three running rows: m74 (the remainder shifted
  by two), killed by tb_pv_peak's quotient_edges, and m66 and m68 (the
  subtrahend and the remainder select), killed by its edge_bins. No
  running row changes which steps hold a register.

## Releases

Release 1.0 is claimed for each of the three blocks. Each VERSION register
reads 1.0 (0x00000100), and so do the C headers in `sw/` and the register
maps of the three interface specifications. The releases are the RTL of
this tree, whose `git rev-parse HEAD:rtl` gives
1c15c2d32d20128780214da3654fb39c0a42f2cb. Every check below was run on
that RTL.

The layouts under the port rule were run with the flow files of the current
`syn/` tree, a5a2d298fa5d0a74e987c2198a94712d8ef3cfa9. The tq_pfc layouts
under the averaged edge were run with the earlier `syn/` tree
7b4a0d039cdadb17de3b7d1c3e26c86ac07374c5, which measured the tree over both
corners at once. The synthesis and gate-level tests of tq_jetmet and
tq_pvfind were rerun on the release RTL with that earlier tree and gave the
figures of their tables unchanged. The flow files changed since then only
in the port delays after the clock tree is built and in the layout reports,
which synthesis and the gate-level tests do not reach, so these were not
rerun. Gate-level simulation with delays was not run for any block.

The three interface specifications now state behaviour that they left
open at the release: the stored width of the RES and CDF entries, STATE on
the first cycles of an event, when REF_PORT is read, an APB access held
through presetn, snapshots and counter increments at a datapath reset,
and the joint reset needed at power-up. `sw/tq_pfc_regs.h` gained the
field masks of RES and CDF. Each statement was checked against the RTL.
The RTL, the register addresses and reset values, and every check are
unchanged by them.

### tq_pfc 1.0

The checks of the tq_pfc release are listed below.

| Check | Result | Make target |
|---|---|---|
| Lint, elaboration, tests, proofs, mutants and coverage of the three blocks | Pass | `make lint elab test formal mutants coverage` |
| Layout of each of the seven units at the reduced set | tq_vtxassoc meets sign-off under the port rule. The other six meet it under the averaged edge only, so their sign-off under the rule is not shown (tq_pfc's layout table and first known issue) | `make pnr UNIT=... SIZE=reduced` |
| Gate-level test at the reduced set, reset from X | Pass on the 148,362-cell netlist | `make gates` |
| Full-size synthesis, ASAP7 slow corner at 320 MHz | Worst slack +1579.2 ps before placement | `make synth` |

The known issues of tq_pfc list no missing feature, data corruption or
hang. The release does not claim layout sign-off under the port rule for
the six units that were not rerun.

### tq_jetmet 1.0

The checks of the tq_jetmet release are listed below.

| Check | Result | Make target |
|---|---|---|
| Lint, elaboration, tests, proofs, mutants and coverage of the three blocks | Pass | `make lint elab test formal mutants coverage` |
| Layout of each of the five units at the layout sizes | Every unit meets sign-off under the port rule (tq_jetmet's layout table) | `make pnr BLOCK=tq_jetmet UNIT=...` |
| Gate-level test at the layout sizes, reset from X | Pass on the 79,539-cell netlist, latency 150 | `make gates BLOCK=tq_jetmet` |
| Full-size synthesis, ASAP7 slow corner at 320 MHz | Worst slack +1681.9 ps before placement | `make synth BLOCK=tq_jetmet` |

The known issues of tq_jetmet list no missing feature, data corruption or
hang.

### tq_pvfind 1.0

The checks of the tq_pvfind release are listed below.

| Check | Result | Make target |
|---|---|---|
| Lint, elaboration, tests, proofs, mutants and coverage of the three blocks | Pass | `make lint elab test formal mutants coverage` |
| Layout of the whole block at 32 bins | Meets sign-off under the port rule (tq_pvfind's layout table) | `make pnr BLOCK=tq_pvfind` |
| Gate-level test at 32 bins, reset from X | Pass on the 39,312-cell netlist, latency 64 | `make gates BLOCK=tq_pvfind` |
| Full-size synthesis, ASAP7 slow corner at 320 MHz | Worst slack +1770.8 ps before placement | `make synth BLOCK=tq_pvfind` |

The known issues of tq_pvfind list no missing feature, data corruption or
hang.
