# =============================================================================
# tb_pv_gates.py : tq_pvfind netlist tests at the layout size
# =============================================================================
import json
import os
import pathlib
import sys
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "top_pv"))

from pvenv import CLOCK_PS, PvEnv, Stimulus, apb_master, gen  # noqa: E402
from pvmodel import decode_vertex  # noqa: E402
from pvmodel.config import CNT_NO_VTX, CNT_VTX_SENT, ID_VALUE  # noqa: E402

CONTROL = ("m_vtx_tvalid", "m_vtx_tlast", "pready", "pslverr")
DATA = ("m_vtx_tdata", "prdata")
RESET_CYCLES = 8
FIGURES = "figures.json"


def check_bin_shift():
    """The run script gives the layout bin shift, which pvenv's Stimulus reads."""
    if "TQV_BIN_SHIFT" not in os.environ:
        raise RuntimeError("TQV_BIN_SHIFT not set, the run script gives the layout size")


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


# =============================================================================
# Environment
# =============================================================================
class GateEnv(PvEnv):
    """The top-level environment, stopping at the first cycle with an unknown output.

    Accesses with setup on cycle 0 are queued during the last reset cycle,
    which the per-cycle loop cannot do, so they are sent from run().
    """

    def __init__(self, dut, stim):
        super().__init__(dut, stim)
        self.at_start = []
        self.checked = 0

    def sample(self, cycle):
        missing = unknown(self.dut, CONTROL + DATA)
        if missing:
            raise AssertionError(f"cycle {cycle} after reset: {', '.join(missing)} not known")
        self.checked += 1
        super().sample(cycle)

    async def run(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False)
        self.apb = apb_master(dut)
        for signals in self.links:
            for signal in signals:
                signal.value = 0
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
                self.apb.read_nowait(access.offset, prot=access.prot)

        await with_timeout(self.cycles(), (self.n_cycles + 64) * CLOCK_PS, "ps")
        for _ in range(4):
            await RisingEdge(dut.clk)
        self.finish()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_reset_from_x(dut):
    # Every register starts at X. Both resets are held low and released with
    # an aligning header and an ID read in its setup phase on the first cycle
    # after reset, then a second event and the status reads follow.
    check_bin_shift()
    start = time.monotonic()
    stim = Stimulus(boot=False, bx0=200)
    stim.bus_free = 0
    stim.read("ID", setup=0, key="reset.ID")
    stim.read("LATENCY", key="reset.LATENCY")
    events = gen.EventGen(4101, n_pu=30).events(2)
    heads = [stim.frame(events[0].links, head=0, source=events[0]),
             stim.frame(events[1].links, source=events[1])]
    stim.status_reads()
    env = GateEnv(dut, stim)
    try:
        await env.run()
    finally:
        record("reset_from_x", {"cycles": sim_cycles(), "reset_cycles": RESET_CYCLES,
                                "cycles_checked": env.checked, "outputs": len(CONTROL + DATA),
                                "unknown_at_start": len(env.at_start),
                                "latencies": sorted(set(env.latencies.values())),
                                "seconds": round(time.monotonic() - start, 1)})
    dut._log.info("unknown before the first clock edge: %s", ", ".join(env.at_start) or "none")

    env.expect(env.at_start, "no output unknown before the first clock edge, so the netlist "
                             "did not start from X")
    env.expect(env.checked == env.n_cycles, f"{env.checked} of {env.n_cycles} cycles checked")
    pins = stim.placed("reset.ID").seen
    env.expect(pins is not None and (pins["done"], pins["prdata"], pins["pslverr"]) ==
               (2, ID_VALUE, 0), f"ID read set up on cycle 0 seen as {pins}")
    sent = [h for h in heads if stim.run.event_at(h) is not None and stim.run.event_at(h).sent]
    env.expect(sent == heads, f"the model sends words for the events on {sent}, not {heads}")
    late = [h for h in heads if env.latencies.get(h) != stim.cfg.latency]
    env.expect(not late, f"no word {stim.cfg.latency} cycles after the headers on {late}")
    env.conclude()


@cocotb.test()
async def test_events(dut):
    # Generator events with random gaps and noise on idle cycles, an empty
    # event, one whose tracks all fail the cuts and a full one, back to back.
    check_bin_shift()
    start = time.monotonic()
    stim = Stimulus(seed=4201, bx0=300, noise=True)
    heads = stim.events(gen.EventGen(4202, n_pu=40).events(4))
    empty = stim.frame([[], [], []])
    cut = stim.frame([[gen.track(7, 0, 40)], [gen.track(100, 700, -40)], []])
    heads += [empty, cut]
    heads += stim.events(gen.EventGen(4203, n_pu=60, full=True).events(1))
    stim.status_reads()
    env = GateEnv(dut, stim)
    try:
        await env.run()
    finally:
        record("events", {"events": len(heads), "cycles": sim_cycles(),
                          "cycles_compared": env.checked, "words": len(env.observed),
                          "mismatches": len(env.mismatches),
                          "apb_accesses": len(stim.accesses),
                          "latencies": sorted(set(env.latencies.values())),
                          "seconds": round(time.monotonic() - start, 1)})

    run = stim.run
    expected = {h: run.event_at(h) for h in heads}
    env.expect(None not in expected.values(), "the model left an event unaligned")
    absent = [h for h, event in expected.items() if event is not None and not event.sent]
    env.expect(absent == [empty, cut], f"the model sends no word on {absent}, "
                                       f"expected {[empty, cut]}")
    for h, event in expected.items():
        if event is None or not event.sent:
            continue
        seen = env.word_of(h)
        want = decode_vertex(event.word)
        env.expect(seen == want, f"event on {h}: word {seen}, model {want}")
    for h in absent:
        env.expect(env.word_of(h) is None, f"event on {h}: a word was sent")
    env.expect(len(env.observed) == len(heads) - len(absent),
               f"{len(env.observed)} words for {len(heads) - len(absent)} events")
    env.expect(set(env.latencies.values()) == {stim.cfg.latency},
               f"latencies {sorted(set(env.latencies.values()))}")
    counts = [env.read_data(f"end.COUNT{index}") for index in (CNT_VTX_SENT, CNT_NO_VTX)]
    env.expect(counts == [len(heads) - len(absent), len(absent)],
               f"VTX_SENT and NO_VTX read {counts}")
    env.conclude()
