# =============================================================================
# tb_chain3.py : tq_pvfind, tq_pfc and tq_jetmet chained testbench
# =============================================================================
import os
import pathlib
import sys

import cocotb

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

import chain3env  # noqa: E402
from chain3env import (FRAME, JM_LATENCY, PF_LATENCY, PV_LATENCY, STAGES,  # noqa: E402
                       ChainEnv, chain_events, unchanged_events)

Z0_WIN = 20
COUNT_VTX_UNMATCHED = "COUNT7"


def vertex_headers(env):
    """tq_pfc's header of every event against the vertex word tq_pvfind sent for it."""
    by_head = {event.head: event for event in env.pv.events}
    checked = 0
    for frame in env.pf.board.observed:
        head = frame.cycle - PF_LATENCY
        event = by_head.get(head)
        if event is None or head not in env.trace.event_cycles:
            continue
        word = env.vtx_seen.get(head + PV_LATENCY)
        where = f"event with header on cycle {head}"
        if word is None:
            env.expect(frame.header["vtx_miss"] == 1,
                       f"{where}: no vertex word sent, tq_pfc header has VTX_MISS clear")
        else:
            z0 = chain3env.pv_words.decode_vertex(word)["z0"]
            env.expect(frame.header["vtx_miss"] == 0 and frame.header["z0"] == z0,
                       f"{where}: vertex word z0 {z0}, tq_pfc header VTX_MISS "
                       f"{frame.header['vtx_miss']} z0 {frame.header['z0']}")
        checked += 1
    return checked


def check_latencies(env):
    figures = env.block_latencies()
    wanted = {"tq_pvfind": [PV_LATENCY], "tq_pfc": [PF_LATENCY], "tq_jetmet": [JM_LATENCY]}
    for block, values in figures.items():
        env.expect(values == wanted[block], f"{block} latencies {values}, specified "
                                            f"{wanted[block]}")
    env.log.info("latency in cycles: tq_pvfind %s (vertex on tq_pfc's cycle %s), tq_pfc %s, "
                 "tq_jetmet %s", figures["tq_pvfind"],
                 [v + STAGES for v in figures["tq_pvfind"]], figures["tq_pfc"],
                 figures["tq_jetmet"])


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_chain_events(dut):
    """Generator events through all three blocks, each vertex far from the previous one."""
    events = chain_events(3101, 12, spacing=3 * Z0_WIN, full=(7,))
    env = ChainEnv(dut, events, orbit_len=6, gaps_seed=3102)

    # the stimulus must show a word applied to the wrong event
    unchanged = [n for n in unchanged_events(env) if 0 < n < len(events)]
    env.expect(not unchanged, f"events {unchanged} give the same candidates with the "
                              f"previous event's vertex")

    sent = [e for e in env.pv.events if e.sent and e.head in env.trace.event_cycles]
    env.expect(len(sent) == len(events), f"the model sends {len(sent)} vertex words for "
                                         f"{len(events)} events")

    await env.run()
    checked = vertex_headers(env)
    env.expect(checked == len(events), f"{checked} tq_pfc headers of {len(events)} events")
    check_latencies(env)
    env.conclude()


@cocotb.test()
async def test_pfc_reset_alone(dut):
    """tq_pfc reset mid-orbit realigns while tq_pvfind stays aligned."""
    orbit_len = 6
    events = chain_events(3201, 20, spacing=3 * Z0_WIN)
    lead = chain3env.topenv.LEAD
    heads = [lead + FRAME * n for n in range(len(events))]
    first = heads[8] + 20
    last = first + 2
    aligning = heads[12]
    word = aligning - FRAME + PV_LATENCY + STAGES
    reads = [
        (heads[8], COUNT_VTX_UNMATCHED, "before"),
        (last + 1, "ID", "first"),
        (aligning - 8, COUNT_VTX_UNMATCHED, "aligning"),
        (word + 4, COUNT_VTX_UNMATCHED, "after"),
        (heads[-1] + PV_LATENCY + 8, COUNT_VTX_UNMATCHED, "end"),
    ]
    env = ChainEnv(dut, events, orbit_len=orbit_len, gaps_seed=3202,
                   pf_resets=[(first, last)], pf_reads=reads)
    await env.run()

    values = {note: env.pf_read(note) for _, _, note in reads}
    env.expect(None not in values.values(), f"tq_pfc reads {values}")
    if None not in values.values():
        env.expect(values["first"] == chain3env.topenv.ID_VALUE,
                   f"ID read on the first cycle after reset gave 0x{values['first']:08x}")
        env.expect(values["after"] - values["aligning"] == 1,
                   f"VTX_UNMATCHED went from {values['aligning']} to {values['after']} over "
                   f"tq_pfc's realignment, one expected")
        env.expect(values["end"] == values["after"],
                   f"VTX_UNMATCHED {values['end']} at the end, {values['after']} after the "
                   f"realignment")
    dut._log.info("tq_pfc VTX_UNMATCHED before reset %s, before realignment %s, after %s, "
                  "at the end %s", values["before"], values["aligning"], values["after"],
                  values["end"])

    # tq_pvfind keeps sending, and tq_pfc's frames come back from the aligning event
    env.expect(all(env.pv.event_at(h) is not None for h in heads),
               "tq_pvfind's model lost alignment")
    resumed = [f for f in env.pf.board.observed
               if aligning + PF_LATENCY <= f.cycle <= heads[-1] + PF_LATENCY]
    env.expect(len(resumed) == len(events) - 12,
               f"{len(resumed)} tq_pfc frames after the realignment, {len(events) - 12} events")
    env.expect(all(f.header["event"] == n for n, f in enumerate(resumed)),
               "tq_pfc event numbers after the realignment do not restart at 0")
    vertex_headers(env)
    check_latencies(env)
    env.conclude()


@cocotb.test()
async def test_vertex_efficiency(dut):
    """Unselected generator events, with the vertex found against the true primary."""
    events = chain_events(3301, 30)
    env = ChainEnv(dut, events, orbit_len=6, gaps_seed=3302)
    await env.run()

    near = 0
    missing = 0
    for event, head in zip(events, env.trace.event_cycles):
        word = env.vtx_seen.get(head + PV_LATENCY)
        if word is None:
            missing += 1
        elif abs(chain3env.pv_words.decode_vertex(word)["z0"] - event.pv_z0) <= Z0_WIN:
            near += 1
    total = len(events)
    dut._log.info("chain: vertex within %d LSB of the true primary: %d of %d (%.0f%%), "
                  "no word: %d", Z0_WIN, near, total, 100.0 * near / total, missing)
    vertex_headers(env)
    check_latencies(env)
    env.conclude()


# =============================================================================
# Runner
# =============================================================================
if __name__ == "__main__":
    import cocotb_tools.runner
    import tqrun

    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    sources = []
    for name in ("tq_pvfind.f", "tq_pfc.f", "tq_jetmet.f"):
        for path in tqrun.read_filelist(tqrun.RTL / name):
            if path not in sources:
                sources.append(path)
    sources += sorted(str(path) for path in (ROOT / "dv" / "sva").glob("*.sv"))
    sources.append(str(HERE / "tq_chain3.v"))
    os.environ["TQ_CHAIN3_STAGES"] = str(STAGES)
    tqrun.run_bench("chain3", "tq_chain3", sources, "tb_chain3", HERE,
                    parameters={"VTX_STAGES": STAGES})
