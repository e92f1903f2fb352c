# =============================================================================
# tb_gates.py : tq_pfc netlist tests at the layout capacities
# =============================================================================
import json
import pathlib
import sys
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "top"))

import drivers  # noqa: E402
from topenv import (FRAME, ID_VALUE, TopEnv, event_trace, generator,  # noqa: E402
                    layout_sizes)

SIZES = layout_sizes("reduced")
CONTROL = ("m_pf0_tvalid", "m_pf0_tlast", "m_pf0_tuser",
           "m_pf1_tvalid", "m_pf1_tlast", "m_pf1_tuser",
           "m_pf2_tvalid", "m_pf2_tlast", "m_pf2_tuser",
           "pready", "pslverr")
RESET_CYCLES = 8
FIGURES = "figures.json"


def record(name, figures):
    """Adds one test's figures to the file the run script reports from."""
    path = pathlib.Path(FIGURES)
    data = json.loads(path.read_text()) if path.exists() else {}
    data[name] = figures
    path.write_text(json.dumps(data, indent=1) + "\n")


def sim_cycles():
    return int(get_sim_time("ps")) // drivers.CLOCK_PS


def unknown(dut):
    return [name for name in CONTROL if not getattr(dut, name).value.is_resolvable]


def events():
    gen = generator(2101)
    return [gen.pileup(n_pu=20, n_jets=2), gen.at_capacity(SIZES.capacity),
            gen.overflow(region=4), gen.full()]


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_reset_from_x(dut):
    # Every register starts at X. Both resets are held low and released with
    # an ID read in its setup phase on the first cycle after reset, and two
    # events follow.
    start = time.monotonic()
    trace = event_trace(events()[:2], orbit_len=4, gaps_seed=2102)
    Clock(dut.clk, drivers.CLOCK_PS, unit="ps",
          period_high=drivers.CLOCK_PS // 2).start(start_high=False)
    link = drivers.LinkDriver(dut, trace)
    link.idle()
    link.set_resets(0, 0)
    apb = drivers.apb_master(dut)
    bus = drivers.ApbMonitor(dut)

    await RisingEdge(dut.clk)
    await ReadOnly()
    at_start = unknown(dut)
    for _ in range(RESET_CYCLES - 1):
        await RisingEdge(dut.clk)
    await ReadOnly()
    apb.read_nowait(0x000)

    # cycle 0 is the first one with both resets high
    await RisingEdge(dut.clk)
    link.apply(0)
    bad = []
    for cycle in range(trace.n_cycles):
        await ReadOnly()
        names = unknown(dut)
        if names:
            bad.append((cycle, names))
        else:
            bus.sample(cycle)
        await RisingEdge(dut.clk)
        link.apply(cycle + 1)

    for cycle, names in bad[:12]:
        dut._log.error("cycle %d after reset: %s not known", cycle, ", ".join(names))
    dut._log.info("unknown before the first reset edge: %s", ", ".join(at_start) or "none")
    record("reset_from_x", {"cycles": sim_cycles(), "reset_cycles": RESET_CYCLES,
                            "cycles_checked": trace.n_cycles, "outputs": len(CONTROL),
                            "unknown_cycles": len(bad),
                            "seconds": round(time.monotonic() - start, 1)})
    assert not bad, f"control outputs unknown on {len(bad)} cycle(s) after reset, first " \
                    f"{bad[0]}"
    assert not bus.errors, f"APB pin rule broken: {bus.errors[0]}"
    want = {"setup": 0, "write": False, "offset": 0x000, "done": 2, "pslverr": 0,
            "prdata": ID_VALUE}
    assert bus.accesses == [want], f"ID read after reset seen as {bus.accesses}, " \
                                   f"expected {want}"


@cocotb.test()
async def test_events(dut):
    start = time.monotonic()
    batch = events()
    trace = event_trace(batch, gaps_seed=2103)
    env = TopEnv(dut, trace, sizes=SIZES, probes=False)
    await env.run()
    env.expect(len(env.latencies) == len(batch),
               f"latency measured on {len(env.latencies)} of {len(batch)} events")
    frames = len(env.board.observed)
    record("events", {"events": len(batch), "cycles": sim_cycles(),
                      "stream_beats_compared": 3 * env.board.checked,
                      "frames": frames, "frame_beats": 3 * FRAME * frames,
                      "mismatches": env.board.mismatches,
                      "latencies": sorted(set(env.latencies)),
                      "seconds": round(time.monotonic() - start, 1)})
    env.conclude()
