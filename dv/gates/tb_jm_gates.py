# =============================================================================
# tb_jm_gates.py : tq_jetmet netlist tests at the layout capacities
# =============================================================================
import json
import os
import pathlib
import sys
import time

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "top_jm"))

from jmenv import (CLOCK_PS, LATENCY, OUT_BEATS, JetMetEnv, Stimulus,  # noqa: E402
                   apb_master, cases, gen, words)
from jmmodel.config import ID_VALUE, NCAND_FRAME  # noqa: E402

CONTROL = ("m_jet_tvalid", "m_jet_tlast", "m_jet_tuser", "pready", "pslverr")
DATA = ("m_jet_tdata", "prdata")
RESET_CYCLES = 8
FIGURES = "figures.json"


def layout_sizes():
    """Ranks per region and jets per event that the run script read from the flow."""
    try:
        return int(os.environ["TQJ_NRANK"]), int(os.environ["TQJ_NJET"])
    except KeyError as error:
        raise RuntimeError(f"{error} not set, the run script gives the layout sizes") from None


def record(name, figures):
    """Adds one test's figures to the file the run script reports from."""
    path = pathlib.Path(FIGURES)
    data = json.loads(path.read_text()) if path.exists() else {}
    data[name] = figures
    path.write_text(json.dumps(data, indent=1) + "\n")


def sim_cycles():
    return int(get_sim_time("ps")) // CLOCK_PS


def unknown(dut, names):
    return [name for name in names if not getattr(dut, name).value.is_resolvable]


def readable_seeds(rng, count, nrank, pt_min=1000, pt_max=4000):
    """count seeds of distinct pT on ranks the build reads, clear of each other's cones."""
    pts = sorted((int(p) for p in rng.choice(np.arange(pt_min, pt_max), count, replace=False)),
                 reverse=True)
    places = rng.permutation([18 * r + k for r in range(6) for k in range(nrank)])[:count]
    cands = [0] * NCAND_FRAME
    for j, (pt, index) in enumerate(zip(pts, places)):
        cands[int(index)] = words.cand_word(pt, *gen.seed_position(j))
    return cands


def out_beats(stim, n_cycles):
    """Cycles on which the model puts a valid beat on m_jet."""
    return sum(1 for cycle in range(n_cycles) if stim.model.m_jet(cycle)[0])


# =============================================================================
# Environment
# =============================================================================
class GateEnv(JetMetEnv):
    """The top-level environment, stopping at the first cycle with an unknown output.

    Accesses with setup on cycle 0 are started during the last reset cycle,
    which the per-cycle loop cannot do, so they are sent from run().
    """

    def __init__(self, dut, stim):
        super().__init__(dut, stim)
        self.at_start = []
        self.checked = 0

    def sample(self, cycle):
        control = unknown(self.dut, CONTROL)
        data = unknown(self.dut, DATA)
        if control or data:
            raise AssertionError(f"cycle {cycle} after reset: {', '.join(control + data)} "
                                 f"not known")
        self.checked += 1
        super().sample(cycle)

    async def run(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False)
        self.apb = apb_master(dut, self.prefix)
        self._idle_inputs()
        dut.aresetn.value = 0
        dut.presetn.value = 0

        # before the first clock edge
        await Timer(CLOCK_PS // 4, "ps")
        await ReadOnly()
        self.at_start = unknown(dut, CONTROL + DATA)

        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        await ReadOnly()
        for access in self.stim.accesses:
            if access.setup == 0:
                self.send(access)

        await with_timeout(self.cycles(), (self.n_cycles + 64) * CLOCK_PS, "ps")
        for _ in range(4):
            await RisingEdge(dut.clk)
        self.finish()


def stimulus(first_read=False):
    nrank, njet = layout_sizes()
    stim = Stimulus(nrank, njet, boot=not first_read)
    if first_read:
        # The bus is taken as free from cycle 0, so the ID read is set up on
        # the first cycle after reset.
        stim.bus_free = 0
        stim.read("ID", setup=0, key="reset.ID")
        stim.read("LATENCY", key="reset.LATENCY")
    return stim


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_reset_from_x(dut):
    # Every register starts at X. Both resets are held low and released with
    # an ID read in its setup phase on the first cycle after reset, then two
    # events and their output frames follow.
    start = time.monotonic()
    stim = stimulus(first_read=True)
    source = gen.CandGen(3101)
    heads = stim.frames([source.full(), source.random(60)], bx0=120)
    stim.flush()
    env = GateEnv(dut, stim)
    try:
        await env.run()
    finally:
        record("reset_from_x", {"cycles": sim_cycles(), "reset_cycles": RESET_CYCLES,
                                "cycles_checked": env.checked, "outputs": len(CONTROL),
                                "unknown_at_start": len(env.at_start),
                                "seconds": round(time.monotonic() - start, 1)})
    dut._log.info("unknown before the first clock edge: %s", ", ".join(env.at_start) or "none")

    env.expect(env.at_start, "no output unknown before the first clock edge, so the netlist "
                             "did not start from X")
    pins = stim.placed("reset.ID").seen
    env.expect(pins is not None and (pins["done"], pins["prdata"], pins["pslverr"]) ==
               (2, ID_VALUE, 0), f"ID read set up on cycle 0 seen as {pins}")
    late = [h for h in heads if h + LATENCY not in env.headers]
    env.expect(not late, f"no output header {LATENCY} cycles after the input headers on {late}")
    env.conclude()


@cocotb.test()
async def test_events(dut):
    # Two events from tq_pfc's generator and model, then full events, one of
    # them with more seeds than jets, and a pile-up event, back to back.
    start = time.monotonic()
    stim = stimulus()
    physics, _ = gen.pfc_slots(2, seed=3201, n_pu=40, n_jets=3)
    heads = [stim.slot(s) for s in physics]
    source = gen.CandGen(3202)
    seeds = readable_seeds(np.random.default_rng(3203), 13, stim.nrank)
    full = [source.full(), [s or c for s, c in zip(seeds, source.full())], source.full()]
    heads += stim.counted(full + [source.pileup(n_soft=80, n_hard=3)])
    stim.flush()
    stim.status_reads()
    env = GateEnv(dut, stim)
    try:
        await env.run()
    finally:
        record("events", {"events": len(heads), "cycles": sim_cycles(),
                          "beats_compared": env.checked,
                          "valid_beats": out_beats(stim, env.checked),
                          "frames": len(env.headers), "mismatches": len(env.mismatches),
                          "apb_accesses": len(stim.accesses),
                          "latencies": sorted(set(env.latencies)),
                          "seconds": round(time.monotonic() - start, 1)})

    outputs = [stim.outputs[h] for h in heads]
    env.expect(None not in outputs, "the model left an event unaligned")
    jets = sum(1 for out in outputs if out for j in cases.jets(out) if j is not None)
    env.expect(jets >= len(heads), f"the model gives {jets} jets in {len(heads)} events")
    env.expect(set(env.latencies) == {LATENCY}, f"latencies {sorted(set(env.latencies))}")
    whole = [h for h in heads if env.words_of(h) is not None]
    env.expect(len(whole) == len(heads),
               f"{len(whole)} of {len(heads)} events gave a whole {OUT_BEATS}-beat frame")
    env.conclude()
