# =============================================================================
# tb_reduced.py : tq_pfc top-level tests at each set of layout capacities
# =============================================================================
import os
import pathlib
import sys

import cocotb

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

import numpy as np  # noqa: E402
import scoreboard as sb  # noqa: E402
from topenv import EventSpec, generator, layout_sizes, obj, run_events  # noqa: E402

SIZES = layout_sizes()
DROPS = ("drop_trk", "drop_had", "drop_em", "drop_mu")


# =============================================================================
# Helpers
# =============================================================================
def check_build(dut):
    """The simulated block must hold the capacities the model is run with."""
    built = {"ntrk": len(dut.rb_trk_valid), "nhad": len(dut.rb_had_valid),
             "nem": len(dut.rb_em_valid), "nmu": len(dut.rb_mu_valid),
             "nch": len(dut.lk_ch) // 50, "nne": len(dut.lk_ne) // 47}
    want = {name: getattr(SIZES, name) for name in built}
    assert built == want, f"block built with {built}, layout capacities {want}"


async def run(dut, events, **kwargs):
    check_build(dut)
    env = await run_events(dut, events, sizes=SIZES, **kwargs)
    env.expect(len(env.latencies) == len(events),
               f"latency measured on {len(env.latencies)} of {len(events)} events")
    return env


def lists_at(env, index):
    """List lengths of every region of trace event index, from the model."""
    head = env.trace.event_cycles[index]
    event = next(e for e in env.result.events if e["head"] == head)
    return event, [{kind: len(items) for kind, items in info["lists"].items()}
                   for info in event["regions"]]


def at(region, leta, lphi, pt, z0=0):
    eta, phi = sb.to_global(region, leta, lphi, 0)
    return obj(pt, eta, phi, z0)


def dense_region(region, spec, tie):
    """Every track and cluster slot of the region filled, inside the region alone.

    |lphi| < 8 and |leta| < 216 lie in no other region. Tracks are 80 LSB
    apart and clusters sit halfway between two of them, outside every link
    cone and inside the PUPPI cone, so each cluster gives one weighted
    neutral. Hadron h and photon h are mirror images in phi and tie on pT.
    Hadron 0 and photon 0 take weight 255 from the 100 and 75 GeV tracks
    and come out at pT 59, the pT of the last track.
    """
    count = SIZES.ntrk
    assert count <= 6 and max(SIZES.nhad, SIZES.nem) < count, \
        f"capacities {SIZES.capacity} do not fit the dense region layout"
    pts = [400, 300] + [tie] * (count - 3) + [59]
    for k in range(count):
        leta = int(80 * (k - (count - 1) / 2))
        spec.trk[k % 3].append(at(region, leta, 0, pts[k], 0))
    for k in range(max(SIZES.nhad, SIZES.nem)):
        leta = int(80 * (k - (count - 2) / 2))
        if k < SIZES.nhad:
            spec.had[k % 2].append(at(region, leta, -6, 60 + 10 * k))
        if k < SIZES.nem:
            spec.em[k % 2].append(at(region, leta, 6, 60 + 10 * k))


def lepton_region(region, spec):
    """An electron, a muon with a second muon past the capacity, and a pion.

    Everything lies in the region alone, as in dense_region.
    """
    spec.trk[0].append(at(region, -150, 0, 120, 5))
    spec.em[0].append(at(region, -148, 2, 118))
    spec.trk[1].append(at(region, -20, 0, 90, -5))
    spec.mu[0].append(at(region, -18, 3, 88))
    spec.mu[0].append(at(region, 150, -3, 40))
    spec.trk[2].append(at(region, 150, 0, 30, 0))
    spec.had[0].append(at(region, 170, -4, 70))


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_pileup(dut):
    gen = generator(1101)
    rng = np.random.default_rng(1102)
    events = [gen.pileup(n_pu=int(n), n_jets=int(j))
              for n, j in zip(rng.integers(0, 40, 40), rng.integers(0, 4, 40))]
    env = await run(dut, events, gaps_seed=1103)
    truncated = sum(1 for e in env.result.events if e["in_trunc"])
    env.expect(truncated > 0, f"none of {len(events)} pile-up events overflowed in the model")
    env.log.info("pile-up: %d of %d events overflowed", truncated, len(events))
    env.conclude()


@cocotb.test()
async def test_at_capacity(dut):
    gen = generator(1201)
    events = [gen.at_capacity(SIZES.capacity) for _ in range(16)]
    env = await run(dut, events, gaps_seed=1202)
    for index in range(len(events)):
        event, lengths = lists_at(env, index)
        env.expect(all(counts == SIZES.capacity for counts in lengths),
                   f"event {index}: region lists {lengths}, capacity {SIZES.capacity}")
        env.expect(not any(event["drops"].values()), f"event {index}: drops {event['drops']}")
        frame = env.frame_of(index)
        env.expect(frame is not None and frame.header["in_trunc"] == 0,
                   f"event {index} at capacity: IN_TRUNC set or no frame")
    env.conclude()


@cocotb.test()
async def test_full_links(dut):
    gen = generator(1301)
    events = [gen.full() for _ in range(10)]
    for event in events:
        for objects in event.links():
            assert len(objects) == 47, "full event without 47 beats on every link"
    env = await run(dut, events)
    for index in range(len(events)):
        event, lengths = lists_at(env, index)
        env.expect(all(counts == SIZES.capacity for counts in lengths),
                   f"full event {index}: region lists {lengths}, capacity {SIZES.capacity}")
        frame = env.frame_of(index)
        env.expect(frame is not None and frame.header["in_trunc"] == 1,
                   f"full event {index}: IN_TRUNC not set or no frame")
    for name in DROPS:
        env.expect(env.result.status[name] > 0, f"full events: model {name} is zero")
    env.conclude()


@cocotb.test()
async def test_overflow(dut):
    gen = generator(1401)
    events = []
    for region in range(6):
        events.append(gen.overflow(region=region))
        events.append(gen.pileup(n_pu=20, n_jets=1))
    env = await run(dut, events, gaps_seed=1402)
    for index in range(0, len(events), 2):
        frame = env.frame_of(index)
        env.expect(frame is not None and frame.header["in_trunc"] == 1,
                   f"overflow event {index}: IN_TRUNC not set or no frame")
    env.conclude()


@cocotb.test()
async def test_dense_regions(dut):
    # every output slot a region can fill at these capacities, with pT ties
    # between tracks, between a hadron and a photon, and a muon past capacity
    first = EventSpec(vtx_z0=0, vtx_cycle=30)
    for region in (0, 2, 4):
        dense_region(region, first, 200)
    for region in (1, 3, 5):
        lepton_region(region, first)
    second = EventSpec(vtx_z0=0, vtx_cycle=72)
    for region in range(6):
        dense_region(region, second, 150 + 10 * region)
    env = await run(dut, [first, second, EventSpec()])

    most = SIZES.max_candidates
    for index, regions in ((0, (0, 2, 4)), (1, range(6))):
        event, _ = lists_at(env, index)
        frame = env.frame_of(index)
        for region in regions:
            ranked = event["regions"][region]["ranked"]
            env.expect(len(ranked) == most,
                       f"event {index} region {region}: model ranks {len(ranked)} candidates, "
                       f"expected {most}")
            if frame is not None:
                seen = sb.region_candidates(frame, region)
                env.expect(len(seen) == min(most, sb.NOUT),
                           f"event {index} region {region}: {len(seen)} candidates emitted")
    event, _ = lists_at(env, 0)
    muons = 3 * max(0, 2 - SIZES.nmu)
    env.expect(event["drops"]["mu"] == muons,
               f"muon drops {event['drops']['mu']}, expected {muons}")
    if most <= sb.NOUT:
        env.expect(env.result.status["out_trunc"] == 0,
                   f"model truncated {env.result.status['out_trunc']} output candidates")
    env.conclude()


# =============================================================================
# Runner
# =============================================================================
if __name__ == "__main__":
    import cocotb_tools.runner
    import tqrun

    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    from topenv import layout_sets

    sources = tqrun.read_filelist(tqrun.RTL / "tq_pfc.f")
    sources += sorted(str(path) for path in (ROOT / "dv" / "sva").glob("*.sv"))
    # every set of layout capacities, each in its own build
    names = layout_sets()
    if not names:
        sys.exit("tb_reduced: no set of layout capacities in the layout configuration")
    for name in names:
        os.environ["TQ_LAYOUT_SIZE"] = name
        tqrun.run_bench(f"tb_reduced_{name}", "tq_pfc", sources, ["tb_reduced"], HERE,
                        extra_args=layout_sizes(name).defines())
