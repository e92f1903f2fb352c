# =============================================================================
# tb_chain.py : tq_pvfind, tq_pfc and tq_jetmet chained testbench
# =============================================================================
import os
import pathlib
import sys

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

import chainenv  # noqa: E402
from chainenv import (DEPTH, FRAME, JM_LATENCY, PF_LATENCY, PV_LATENCY, STAGES,  # noqa: E402
                      VTX_FROM_PORT, VTX_LAST, ChainEnv, chain_events, jetmet_slots,
                      unchanged_events)

import drivers  # noqa: E402
import topenv  # noqa: E402
from jmenv import JetMetEnv, Stimulus, words  # noqa: E402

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
            z0 = chainenv.pv_words.decode_vertex(word)["z0"]
            env.expect(frame.header["vtx_miss"] == 0 and frame.header["z0"] == z0,
                       f"{where}: vertex word z0 {z0}, tq_pfc header VTX_MISS "
                       f"{frame.header['vtx_miss']} z0 {frame.header['z0']}")
        checked += 1
    return checked


def check_latencies(env):
    figures = env.block_latencies()
    offsets = sorted(set(env.offsets.values()))
    env.expect(offsets == [PV_LATENCY + env.stages],
               f"words on tq_pfc's vertex link on cycles {offsets} of their events, "
               f"{PV_LATENCY + env.stages} expected through {env.stages} stages")
    wanted = {"tq_pvfind": [PV_LATENCY], "tq_pfc": [PF_LATENCY], "tq_jetmet": [JM_LATENCY]}
    for block, values in figures.items():
        env.expect(values == wanted[block], f"{block} latencies {values}, specified "
                                            f"{wanted[block]}")
    env.log.info("latency in cycles: tq_pvfind %s (vertex on tq_pfc's cycle %s), tq_pfc %s, "
                 "tq_jetmet %s", figures["tq_pvfind"], offsets, figures["tq_pfc"],
                 figures["tq_jetmet"])


# -----------------------------------------------------------------------------
# Vertex link driven by the testbench
# -----------------------------------------------------------------------------
async def beside_pfc(dut, trace, failures):
    """tq_jetmet's resets on tq_pfc's trace windows, tq_pvfind held in reset.

    The resets of tq_jetmet are written after the same clock edges as
    tq_pfc's, so the two blocks see one reset net.
    """
    areset = topenv.windows(trace.resets)
    preset = topenv.windows(getattr(trace, "presets", []))
    for _ in range(drivers.RESET_CYCLES):
        await RisingEdge(dut.clk)
    resets = (0, 0)
    for cycle in range(trace.n_cycles):
        await RisingEdge(dut.clk)
        wanted = (0 if cycle in areset else 1, 0 if cycle in preset else 1)
        if wanted != resets:
            dut.jm_aresetn.value, dut.jm_presetn.value = wanted
            resets = wanted
        await ReadOnly()
        if int(dut.m_vtx_tvalid.value) or int(dut.pv_pready.value):
            failures.append(f"cycle {cycle}: tq_pvfind in reset shows m_vtx_tvalid "
                            f"{dut.m_vtx_tvalid.value} pready {dut.pv_pready.value}")


def hold_pvfind(dut):
    dut.pv_aresetn.value = 0
    dut.pv_presetn.value = 0
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
        getattr(dut, f"pv_{name}").value = 0


# =============================================================================
# Tests
# =============================================================================
async def spaced_events(dut, seed, stages):
    """Spaced events through all three blocks, each word checked against its own event."""
    events = chain_events(seed, 12, spacing=3 * Z0_WIN, full=(7,))
    env = ChainEnv(dut, events, orbit_len=6, gaps_seed=seed + 1, stages=stages)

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
    return env


@cocotb.test()
async def test_chain_events(dut):
    """Generator events through all three blocks, each vertex far from the previous one."""
    env = await spaced_events(dut, 3101, STAGES)
    env.conclude()


@cocotb.test()
async def test_vertex_last_cycle(dut):
    """Nine stages, so every word reaches tq_pfc on cycle 72, the last of its window."""
    env = await spaced_events(dut, 3401, DEPTH)
    offsets = env.offsets
    env.expect(len(offsets) == len(env.trace.event_cycles),
               f"{len(offsets)} words on tq_pfc's vertex link for "
               f"{len(env.trace.event_cycles)} events")
    env.expect(set(offsets.values()) == {VTX_LAST},
               f"words on tq_pfc's vertex link on cycles {sorted(set(offsets.values()))} of "
               f"their events, the window ends on {VTX_LAST}")
    dut._log.info("tq_pfc's vertex link: %d words, cycle %s after the input header",
                  len(offsets), sorted(set(offsets.values())))
    env.conclude()


@cocotb.test()
async def test_pfc_reset_alone(dut):
    """tq_pfc reset mid-orbit realigns while tq_pvfind stays aligned."""
    orbit_len = 6
    events = chain_events(3201, 20, spacing=3 * Z0_WIN)
    lead = chainenv.topenv.LEAD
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
        env.expect(values["first"] == chainenv.topenv.ID_VALUE,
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
        elif abs(chainenv.pv_words.decode_vertex(word)["z0"] - event.pv_z0) <= Z0_WIN:
            near += 1
    total = len(events)
    dut._log.info("chain: vertex within %d LSB of the true primary: %d of %d (%.0f%%), "
                  "no word: %d", Z0_WIN, near, total, 100.0 * near / total, missing)
    vertex_headers(env)
    check_latencies(env)
    env.conclude()


@cocotb.test()
async def test_pfc_jetmet(dut):
    """Physics events through tq_pfc and tq_jetmet, tq_pfc's vertex link driven by the
    testbench, against tq_pfc's model followed by jmmodel."""
    dut.vtx_sel.value = VTX_FROM_PORT
    hold_pvfind(dut)
    dut.jm_aresetn.value = 0
    dut.jm_presetn.value = 0

    source = topenv.generator(1207)
    events = [source.pileup(n_pu=40, n_jets=3) for _ in range(10)] + [source.full()]
    trace = topenv.event_trace(events, gaps_seed=1208)
    last = trace.event_cycles[-1]
    trace.n_cycles = max(trace.n_cycles, last + PF_LATENCY + JM_LATENCY + 2 * FRAME)
    pfc = topenv.TopEnv(dut, trace, probes=False)

    stim = Stimulus()
    heads = []
    for head, slot in jetmet_slots(pfc.result, trace.n_cycles - FRAME):
        heads.append(stim.slot(slot, head=head, drive=False))
    stim.status_reads()
    if stim.n_cycles() > trace.n_cycles:
        raise ValueError(f"tq_jetmet accesses run to cycle {stim.n_cycles()}, the trace ends "
                         f"on {trace.n_cycles}")
    jetmet = JetMetEnv(dut, stim, prefix="jm_", drive=False)

    bystander = []
    follow = cocotb.start_soon(jetmet.follow(drivers.RESET_CYCLES))
    beside = cocotb.start_soon(beside_pfc(dut, trace, bystander))
    await pfc.run()
    await follow
    await beside
    for text in bystander[:8]:
        jetmet.fail(text)
    jetmet.expect(not bystander, f"{len(bystander)} cycle(s) with tq_pvfind active in reset")

    # the first tq_pfc frame carries event 0 with ORBIT set, so both blocks
    # number the events alike
    latencies = []
    for cycle in jetmet.headers:
        number = jetmet.observed[cycle][1] >> 32
        if number >= len(trace.event_cycles):
            continue
        latencies.append(cycle - trace.event_cycles[number])
        out = jetmet.frame_at(cycle)
        flags = words.decode_out_header(jetmet.observed[cycle][1])
        jetmet.expect(out is not None and flags["bx"] == trace.bx[number],
                      f"event {number}: output header {flags}")
    jetmet.expect(len(latencies) == len(events),
                  f"{len(latencies)} output frames for {len(events)} chained events")
    jetmet.expect(set(latencies) == {PF_LATENCY + JM_LATENCY},
                  f"chain latencies {sorted(set(latencies))}, expected "
                  f"{PF_LATENCY + JM_LATENCY}")
    dut._log.info("chain latency over %d events, tq_pfc input header to m_jet header: %s cycles",
                  len(latencies), ", ".join(str(v) for v in sorted(set(latencies))))
    jetmet.expect(heads[0] == trace.event_cycles[0] + PF_LATENCY,
                  f"tq_pfc's first frame on cycle {heads[0]}")
    jets = sum(1 for h in heads for w in (stim.outputs[h] or [])[1:13] if w)
    jetmet.expect(jets >= len(events), f"{jets} jets over {len(events)} chained events")
    failures = pfc.failures + jetmet.failures
    if failures:
        raise AssertionError(f"{len(failures)} check(s) failed, first: {failures[0]}")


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
    sources.append(str(HERE / "tq_chain.v"))
    os.environ["TQ_CHAIN_STAGES"] = str(STAGES)
    os.environ["TQ_CHAIN_DEPTH"] = str(DEPTH)
    tqrun.run_bench("chain", "tq_chain", sources, "tb_chain", HERE,
                    parameters={"VTX_DEPTH": DEPTH})
