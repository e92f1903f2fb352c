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
make lint elab test
```

It needs Verilator 5.052, slang, Yosys with read_slang and Python 3.11 with
cocotb 2.1, cocotbext-apb, NumPy and pytest. `.ci/run` installs the Python
packages and runs it. `make formal`, `make mutants`, `make coverage`,
`make synth` and `make pnr` are run separately.

## Measured results

The figures below were measured on the current RTL by the make target named
in each row.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, input header to output header | Constant, at most 192 cycles | 133 cycles for every event of every top-level test | `make test` |
| Throughput | One event every 48 cycles at full occupancy, none dropped | 20 back-to-back events with all eight links at 47 beats, 20 frames | `make test` |
| Candidate bit-match | pT, eta, phi and ID equal to the bit-accurate model | Every output beat of 33 top-level tests equal | `make test` |
| PUPPI weight error, mean | At most 1/64 | 0.077/64 over 4871 neutrals, 0.311/64 over the 602 emitted | `make test` |
| PUPPI weight error, 99% | Within 2/64 | 100% within 2/64, largest 1.149/64 | `make test` |

## Known issues

- Synthesis, static timing and the layout have not yet completed, so no cell
  count, flip-flop count or slack is reported here.
- The synthesis estimates of tq_link (about 160,000 cells), tq_puppi (about
  155,000) and tq_outsort (about 74,000) are above the architecture's area
  estimates, from a generic mapping before the ASAP7 flow.
- Line and branch coverage of the whole RTL has not been measured.
