# =============================================================================
# tb_top.py : tq_pfc top-level testbench
# =============================================================================
import pathlib
import sys

import cocotb

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

import numpy as np  # noqa: E402
import scoreboard as sb  # noqa: E402
from topenv import (FRAME, LATENCY, LEAD, EventSpec, generator, obj,  # noqa: E402
                    quiet_event, run_events, spread_tracks)


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_smoke(dut):
    gen = generator(101)
    env = await run_events(dut, [gen.pileup(n_pu=40, n_jets=2)])
    env.expect(env.frame_of(0) is not None, "smoke event gave no frame")
    env.conclude()


@cocotb.test()
async def test_pileup_run(dut):
    gen = generator(202)
    events = [gen.pileup(n_pu=int(n), n_jets=int(j))
              for n, j in zip(np.random.default_rng(7).integers(10, 90, 40),
                              np.random.default_rng(8).integers(0, 4, 40))]
    env = await run_events(dut, events, gaps_seed=303)
    env.expect(len(env.latencies) == 40, f"{len(env.latencies)} of 40 events measured")
    env.conclude()


@cocotb.test()
async def test_empty_events(dut):
    gen = generator(404)
    events = [gen.empty() for _ in range(5)]
    events[2].vtx_cycle = None
    env = await run_events(dut, events)
    for index in range(5):
        frame = env.frame_of(index)
        env.expect(frame is not None, f"empty event {index} gave no frame")
        if frame is None:
            continue
        for region in range(6):
            env.expect(not sb.region_candidates(frame, region),
                       f"empty event {index} region {region} emitted candidates")
        env.expect(frame.header["vtx_miss"] == (1 if index == 2 else 0),
                   f"empty event {index}: VTX_MISS {frame.header['vtx_miss']}")
    env.conclude()


@cocotb.test()
async def test_full_occupancy(dut):
    gen = generator(505)
    events = [gen.full() for _ in range(20)]
    for event in events:
        for objects in event.links():
            assert len(objects) == 47, "full event without 47 beats on every link"
    env = await run_events(dut, events)
    env.expect(len(env.latencies) == 20, f"{len(env.latencies)} frames for 20 full events")
    env.conclude()


@cocotb.test()
async def test_overflow(dut):
    gen = generator(606)
    events = [gen.overflow() for _ in range(6)]
    env = await run_events(dut, events, gaps_seed=607)
    for index in range(6):
        frame = env.frame_of(index)
        env.expect(frame is not None and frame.header["in_trunc"] == 1,
                   f"overflow event {index}: IN_TRUNC not set")
    env.expect(sum(env.result.status[k] for k in ("drop_trk", "drop_had", "drop_em",
                                                   "drop_mu")) > 0,
               "overflow events dropped nothing in the model")
    env.conclude()


@cocotb.test()
async def test_vertex_window(dut):
    z0_list = [-60, -25, 0, 18, 45]
    cases = [(72, 30), (73, -40), (None, 0), (0, -15), (72, 12)]
    events = []
    for cycle, z0 in cases:
        event = EventSpec(trk=spread_tracks(z0_list), vtx_z0=z0, vtx_cycle=cycle)
        events.append(event)
    env = await run_events(dut, events)
    for index, (cycle, z0) in enumerate(cases):
        frame = env.frame_of(index)
        if frame is None:
            env.fail(f"vertex event {index} gave no frame")
            continue
        miss = 0 if cycle is not None and cycle <= 72 else 1
        want_z0 = z0 if miss == 0 else 0
        env.expect(frame.header["vtx_miss"] == miss and frame.header["z0"] == want_z0,
                   f"vertex on cycle {cycle}: VTX_MISS {frame.header['vtx_miss']} "
                   f"z0 {frame.header['z0']}, expected {miss} and {want_z0}")
        for region in range(6):
            for cand in sb.region_candidates(frame, region):
                if cand["id"] in sb.ID_CHARGED:
                    flag = 1 if abs(cand["z0"] - want_z0) <= 20 else 0
                    env.expect(cand["vtx"] == flag,
                               f"vertex event {index} region {region}: track z0 {cand['z0']} "
                               f"VTX {cand['vtx']}, expected {flag}")
    env.expect(env.result.status["vtx_late"] == 1, "model did not count the late vertex")
    env.conclude()


@cocotb.test()
async def test_vertex_neighbours(dut):
    z0_list = [-60, -25, 0, 18, 45]
    plan = [(20, 40), (None, 0), (60, -30), (20, 10), (None, 0), (None, 0), (5, -55),
            (70, 25)]
    events = [EventSpec(trk=spread_tracks(z0_list), vtx_z0=z0, vtx_cycle=cycle)
              for cycle, z0 in plan]
    env = await run_events(dut, events)
    for index, (cycle, z0) in enumerate(plan):
        frame = env.frame_of(index)
        if frame is None:
            env.fail(f"vertex event {index} gave no frame")
            continue
        miss = 1 if cycle is None else 0
        env.expect(frame.header["vtx_miss"] == miss and frame.header["z0"] == (z0 if not miss
                                                                               else 0),
                   f"event {index}: VTX_MISS {frame.header['vtx_miss']} z0 "
                   f"{frame.header['z0']}, vertex plan {cycle, z0}")
    env.conclude()


@cocotb.test()
async def test_region_edges(dut):
    edge_tracks = [
        obj(80, 0, 0, 0), obj(81, -1, 0, 0), obj(82, 0, -80, 0), obj(83, 0, 79, 0),
        obj(84, 0, 80, 0), obj(85, -576, -240, 0), obj(86, 575, 239, 0),
        obj(87, -648, -312, 0), obj(88, 647, 311, 0), obj(89, 71, -9, 0),
        obj(90, 72, -8, 0), obj(91, -72, 151, 0), obj(92, -73, 152, 0),
        obj(93, 648, 0, 0), obj(94, 0, 312, 0), obj(95, -649, 0, 0), obj(96, 0, -313, 0),
    ]
    wrap_objects = [obj(97, 0, 719, 0), obj(98, 0, -720, 0), obj(99, 100, 700, 0)]
    clusters = [obj(120, 0, -80), obj(121, -288, 80), obj(122, 360, -152), obj(123, -361, 151)]
    em = [obj(60, 287, -81), obj(61, -289, 240), obj(62, 0, 719)]
    first = EventSpec(trk=[edge_tracks[0::3], edge_tracks[1::3], edge_tracks[2::3]],
                      had=[clusters[:2], clusters[2:]], em=[em[:2], em[2:]],
                      mu=[[obj(50, 0, -81)]])
    second = EventSpec(trk=[wrap_objects, [], []], had=[[obj(70, 10, -719)], []])
    env = await run_events(dut, [first, second, quiet_event()])
    out_of_sector = 4 + 3 + 1 + 1
    env.expect(env.result.status["out_of_sector"] == out_of_sector,
               f"model out_of_sector {env.result.status['out_of_sector']}, "
               f"expected {out_of_sector}")

    # each in-sector core track exactly once, in its own core region
    frame = env.frame_of(0)
    if frame is not None:
        seen = {}
        for region in range(6):
            for cand in sb.region_candidates(frame, region):
                if cand["id"] in sb.ID_CHARGED:
                    seen.setdefault(cand["pt"], []).append(region)
        for track in edge_tracks:
            home = sb.core_region(track["eta"], track["phi"], 0)
            want = [] if home is None else [home]
            env.expect(seen.get(track["pt"], []) == want,
                       f"edge track at eta {track['eta']} phi {track['phi']}: regions "
                       f"{seen.get(track['pt'], [])}, expected {want}")
    else:
        env.fail("edge event gave no frame")
    env.conclude()


@cocotb.test()
async def test_link_corners(dut):
    # equal distance: two hadronic and two EM clusters 10 LSB either side of a track
    equal = EventSpec(
        trk=[[obj(80, 100, 0, 0)], [obj(100, -200, 100, 0)], []],
        had=[[obj(120, 110, 0)], [obj(120, 90, 0)]],
        em=[[obj(40, -200, 108)], [obj(40, -200, 92)]],
    )
    # a 40 GeV track over 10 GeV of hadronic and 4 GeV of EM energy
    hard = EventSpec(
        trk=[[obj(160, 300, 120, 0)], [], []],
        had=[[obj(40, 306, 124)], []],
        em=[[obj(16, 298, 118)], []],
    )
    env = await run_events(dut, [equal, hard, quiet_event()])

    # the lower index (link had0, em0) takes the track
    frame = env.frame_of(0)
    if frame is None:
        env.fail("equal-distance event gave no frame")
    else:
        neutrals = {}
        for region in range(6):
            for cand in sb.region_candidates(frame, region):
                neutrals[(cand["id"], cand["eta"], cand["phi"])] = cand["pt"]
        near = neutrals.get((4, 110, 0), 0)
        far = neutrals.get((4, 90, 0), 0)
        env.expect(0 < near < far, f"equal-distance hadrons: pT {near} at eta 110 and {far} "
                                   f"at eta 90, expected the track taken from eta 110")
        env.expect((5, -200, 92) in neutrals and (5, -200, 108) not in neutrals,
                   "equal-distance EM clusters: photon not left at phi 92 alone")

    frame = env.frame_of(1)
    if frame is None:
        env.fail("hard-track event gave no frame")
    else:
        for region in range(6):
            for cand in sb.region_candidates(frame, region):
                env.expect(cand["id"] in sb.ID_CHARGED,
                           f"hard-track event region {region}: {sb.ID_NAMES[cand['id']]} "
                           f"pT {cand['pt']} emitted beside a track above the calorimeter")
    env.conclude()


@cocotb.test()
async def test_reset_realign(dut):
    gen = generator(808)
    events = [gen.pileup(n_pu=30, n_jets=1) for _ in range(16)]
    heads = [LEAD + FRAME * index for index in range(16)]

    # aresetn in the input of event 2 and in the output frame of event 6,
    # presetn alone under traffic in event 5
    resets = [(heads[2] + 20, heads[2] + 25), (heads[6] + LATENCY + 10, heads[6] + LATENCY + 12)]
    presets = [(heads[5] + 30, heads[5] + 32)]
    apb_after = [last for first, last in resets + presets]
    env = await run_events(dut, events, orbit_len=4, gaps_seed=809, resets=resets,
                           presets=presets, apb_after=apb_after)
    first_of = {4: 4, 5: 4, 6: 4, 12: 12, 13: 12, 14: 12, 15: 12}
    for index in range(16):
        frame = env.frame_of(index)
        produced = frame is not None
        env.expect(produced == (index in first_of),
                   f"event {index}: frame {'seen' if produced else 'missing'} around aresetn")
        if produced and index in first_of:
            number = index - first_of[index]
            env.expect(frame.header["event"] == number,
                       f"event {index}: EVENT {frame.header['event']}, expected {number}")
    env.conclude()


@cocotb.test()
async def test_framing_errors(dut):
    gen = generator(909)
    faults = [None, (0, "no_header"), (3, "extra_after_tlast"), (5, "no_tlast"),
              (7, "bad_bx"), (1, "bad_orbit"), (4, "header_mid"), None]
    events = []
    for fault in faults:
        event = gen.pileup(n_pu=30, n_jets=1)
        if fault is not None:
            port, kind = fault
            objects = event.links()[port]
            if not objects:
                objects.append(obj(40, 100, 20, 0))
            while kind == "extra_after_tlast" and len(objects) > 40:
                objects.pop()
            event.faults = {port: kind}
        events.append(event)
    env = await run_events(dut, events, gaps_seed=910)

    # the block stays aligned after the last event, so every later frame
    # start finds no header on any link
    last = env.trace.event_cycles[-1]
    idle_frames = (env.trace.n_cycles - 1 - last) // FRAME
    proto = [idle_frames] * 8
    align = [0] * 8
    for fault in faults:
        if fault is None:
            continue
        port, kind = fault
        if kind in ("bad_bx", "bad_orbit"):
            align[port] += 1
        else:
            proto[port] += 1
    env.expect(list(env.result.status["proto_err"]) == proto,
               f"model proto_err {env.result.status['proto_err']}, expected {proto}")
    env.expect(list(env.result.status["align_err"]) == align,
               f"model align_err {env.result.status['align_err']}, expected {align}")
    for index, fault in enumerate(faults):
        frame = env.frame_of(index)
        if frame is None:
            env.fail(f"framing event {index} gave no frame")
            continue
        want = 1 if fault is not None and fault[1] not in ("bad_bx", "bad_orbit") else 0
        env.expect(frame.header["link_err"] == want,
                   f"framing event {index} ({fault}): LINK_ERR {frame.header['link_err']}, "
                   f"expected {want}")
    env.conclude()


# =============================================================================
# Runner
# =============================================================================
if __name__ == "__main__":
    import cocotb_tools.runner
    import tqrun

    # The machine is shared, so the C++ build is held to two jobs.
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

    # every top-level test module runs on one build
    modules = [name for name in ("tb_top", "tb_config", "tb_physics")
               if (HERE / f"{name}.py").exists()]
    if len(sys.argv) > 1:
        modules = sys.argv[1:]
    sources = tqrun.read_filelist(tqrun.RTL / "tq_pfc.f")
    sources += sorted(str(path) for path in (ROOT / "dv" / "sva").glob("*.sv"))
    tqrun.run_bench("tb_top", "tq_pfc", sources, modules, HERE)
