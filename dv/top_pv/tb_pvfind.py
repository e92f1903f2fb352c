# =============================================================================
# tb_pvfind.py : tq_pvfind top-level testbench
# =============================================================================
import pathlib
import sys

import cocotb

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from pvenv import Stimulus, gen, run_bench, simulate  # noqa: E402
from pvmodel import find_vertex  # noqa: E402
from pvmodel.config import (CNT_ALIGN, CNT_NO_VTX, CNT_PROTO, CNT_TRK_SEL,  # noqa: E402
                            CNT_VTX_SENT, CTRL_COMMIT, FRAME)

track = gen.track


def z0_in(stim, b, offset=0):
    """A z0 inside bin b of the build."""
    return (b << stim.cfg.bin_shift) - 512 + offset


def counter(env, name, index):
    return env.read_data(f"{name}.COUNT{index}")


def expect_word(env, head, z0=None, total=None, what=""):
    seen = env.word_of(head)
    if seen is None:
        env.fail(f"{what}: no word")
        return
    if z0 is not None:
        env.expect(seen["z0"] == z0, f"{what}: z0 {seen['z0']}, expected {z0}")
    if total is not None:
        env.expect(seen["sum"] == total, f"{what}: SUM {seen['sum']}, expected {total}")


def expect_none(env, head, what=""):
    env.expect(env.word_of(head) is None, f"{what}: a word was sent")


# =============================================================================
# Generator events
# =============================================================================
@cocotb.test()
async def test_physics(dut):
    """Pile-up events with random gaps and noise on idle link cycles."""
    stim = Stimulus(seed=3, noise=True, bx0=100)
    heads = stim.events(gen.EventGen(11, n_pu=40).events(40))
    stim.status_reads()
    env = await simulate(dut, stim)
    close, total, missing = env.vertex_share(heads)
    env.expect(total == len(heads), f"{total} generator events of {len(heads)}")
    env.expect(len(env.latencies) == len(heads) - missing,
               f"latency measured on {len(env.latencies)} events")
    env.conclude()


@cocotb.test()
async def test_back_to_back(dut):
    """20 events with 47 tracks on every link, one event every 48 cycles."""
    stim = Stimulus(seed=4)
    source = gen.EventGen(12, n_pu=60, full=True)
    events = source.events(20)
    heads = stim.events(events)
    stim.status_reads()
    env = await simulate(dut, stim)
    env.vertex_share(heads)
    env.expect(all(len(link) == 47 for e in events for link in e.links), "a link below 47")
    env.expect(all(b - a == FRAME for a, b in zip(heads, heads[1:])), "frames not back to back")
    sent = [h for h in heads if env.word_of(h) is not None]
    env.expect(len(sent) == 20, f"{len(sent)} words for 20 full events")
    env.expect(all(env.latencies.get(h) == stim.cfg.latency for h in heads),
               f"latencies {sorted(set(env.latencies.values()))}")
    env.expect(counter(env, "end", CNT_VTX_SENT) == 20,
               f"VTX_SENT {counter(env, 'end', CNT_VTX_SENT)}")
    selected = sum(1 for e in events for t in e.tracks
                   if t["pt"] >= stim.cfg.pt_min and abs(t["eta"]) <= stim.cfg.eta_max)
    env.expect(counter(env, "end", CNT_TRK_SEL) == selected,
               f"TRK_SEL {counter(env, 'end', CNT_TRK_SEL)}, {selected} selected tracks")
    env.conclude()


# =============================================================================
# Histogram and peak search
# =============================================================================
@cocotb.test()
async def test_same_bin(dut):
    """Three tracks of one cycle in one bin, and two of three on the next cycle."""
    stim = Stimulus(gaps=False)
    b = stim.cfg.nbin // 2 + 3
    near = z0_in(stim, b)
    other = z0_in(stim, b - 9)
    first = stim.frame([[track(40, 0, near, cycle=5), track(30, 0, other, cycle=6)],
                        [track(50, 0, near + 1, cycle=5), track(20, 0, near, cycle=6)],
                        [track(60, 0, near + 2, cycle=5), track(10, 0, near + 3, cycle=6)]])
    # every track of the frame on one cycle in one bin, three frames running
    same = [stim.frame([[track(100 + n, 0, near, cycle=7)], [track(100, 0, near, cycle=7)],
                        [track(100, 0, near, cycle=7)]]) for n in range(3)]
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_word(env, first, total=40 + 50 + 60 + 20 + 10, what="merged bin")
    for n, h in enumerate(same):
        expect_word(env, h, total=300 + n, what=f"one-bin frame {n}")
    env.expect(counter(env, "end", CNT_TRK_SEL) == 6 + 9, "TRK_SEL")
    env.conclude()


@cocotb.test()
async def test_bin_edges(dut):
    """All weight in the first and last bins, a peak at the top edge, two equal windows."""
    stim = Stimulus(gaps=False)
    nbin = stim.cfg.nbin
    half = 1 << (stim.cfg.bin_shift - 1)
    low = stim.frame([[track(80, 0, -512), track(80, 0, -511)], [track(40, 0, -510)], []])
    high = stim.frame([[track(80, 0, 511)], [track(40, 0, 510)], [track(7, 0, 511)]])
    top = stim.frame([[track(30, 0, z0_in(stim, nbin - 1))], [track(10, 0, z0_in(stim, nbin - 2))],
                      [track(5, 0, z0_in(stim, nbin - 5))]])
    equal = stim.frame([[track(20, 0, z0_in(stim, 4)), track(20, 0, z0_in(stim, nbin - 8))],
                        [track(30, 0, z0_in(stim, 5)), track(30, 0, z0_in(stim, nbin - 7))],
                        [track(10, 0, z0_in(stim, 6)), track(10, 0, z0_in(stim, nbin - 6))]])
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_word(env, low, z0=-512 + half, total=200, what="bin 0")
    expect_word(env, high, z0=512 - half, total=120, what="last bin")
    shift = stim.cfg.bin_shift
    # window sums 40 at nbin - 3 and nbin - 2, so the lower one wins with N = 70
    expect_word(env, top, z0=((nbin - 3) << shift) - 512 + half + (70 << shift) // 40, total=40,
                what="top-edge window")
    # the lower of two equal windows, weights 20, 30, 10 from bin 4, N = 50
    expect_word(env, equal, z0=(4 << shift) - 512 + half + (50 << shift) // 60, total=60,
                what="equal windows")
    env.conclude()


# =============================================================================
# Track selection
# =============================================================================
@cocotb.test()
async def test_cuts(dut):
    """pT at PT_MIN and just below, above PT_MAX, |eta| at ETA_MAX and just above."""
    stim = Stimulus(seed=5)
    z0 = z0_in(stim, 40)
    cases = {
        "pt_min":      ([[track(8, 0, z0)], [], []], 8),
        "below_pt":    ([[track(7, 0, z0)], [], []], None),
        "above_max":   ([[track(5000, 0, z0)], [track(16383, 0, z0)], []], 1024),
        "at_max":      ([[], [track(512, 0, z0)], []], 512),
        "eta_edge":    ([[track(20, 550, z0)], [track(20, -550, z0)], []], 40),
        "eta_above":   ([[track(20, 551, z0)], [track(20, -551, z0)], []], None),
        "eta_lowest":  ([[], [], [track(20, -2048, z0)]], None),
    }
    heads = {name: stim.frame(tracks) for name, (tracks, _) in cases.items()}
    stim.status_reads()
    env = await simulate(dut, stim)
    for name, (_, total) in cases.items():
        if total is None:
            expect_none(env, heads[name], name)
        else:
            expect_word(env, heads[name], total=total, what=name)
    env.expect(counter(env, "end", CNT_TRK_SEL) == 1 + 2 + 1 + 2, "TRK_SEL")
    env.conclude()


@cocotb.test()
async def test_empty(dut):
    """Empty events and events whose tracks all fail the cuts send nothing."""
    stim = Stimulus(seed=6)
    heads = [stim.frame([[], [], []]) for _ in range(3)]
    heads.append(stim.frame([[track(7, 0, 0)], [track(100, 700, 0)], []]))
    heads.append(stim.frame([[track(40, 0, 0)], [], []]))
    stim.status_reads()
    env = await simulate(dut, stim)
    for n, h in enumerate(heads[:-1]):
        expect_none(env, h, f"empty event {n}")
    expect_word(env, heads[-1], z0=find_vertex([{"pt": 40, "eta": 0, "z0": 0}], stim.cfg).z0,
                total=40, what="event after the empty ones")
    env.expect(counter(env, "end", CNT_NO_VTX) == 4, f"NO_VTX {counter(env, 'end', CNT_NO_VTX)}")
    env.expect(counter(env, "end", CNT_VTX_SENT) == 1, "VTX_SENT")
    env.conclude()


@cocotb.test()
async def test_peak_min(dut):
    """PEAK_MIN above the peak gives no word, at the peak a word."""
    stim = Stimulus(seed=7)
    stim.write("PEAK_MIN", 100)
    stim.write("CTRL", CTRL_COMMIT)
    z0 = z0_in(stim, 77)
    below = stim.frame([[track(50, 0, z0)], [track(49, 0, z0)], []])
    at = stim.frame([[track(50, 0, z0)], [track(50, 0, z0)], []])
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_none(env, below, "peak 99")
    expect_word(env, at, total=100, what="peak 100")
    env.expect(counter(env, "end", CNT_NO_VTX) == 1, "NO_VTX")
    env.conclude()


@cocotb.test()
async def test_sum_saturation(dut):
    """141 tracks of the largest weight in one bin saturate SUM."""
    stim = Stimulus(gaps=False)
    stim.write("PT_MAX", 16383)
    stim.write("CTRL", CTRL_COMMIT)
    z0 = z0_in(stim, 3)
    heavy = stim.frame([[track(16383, 0, z0)] * 47] * 3)
    light = stim.frame([[track(16383, 0, z0)] * 4, [], []])
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_word(env, heavy, z0=-512 + 3 * (1 << stim.cfg.bin_shift) +
                (1 << (stim.cfg.bin_shift - 1)), total=65535, what="141 tracks")
    expect_word(env, light, total=65532, what="4 tracks")
    env.conclude()


# =============================================================================
# Link framing
# =============================================================================
@cocotb.test()
async def test_framing_faults(dut):
    """Header missing with tracks following, wrong BX and ORBIT, tlast missing, extras."""
    stim = Stimulus(seed=8, noise=True)
    source = gen.EventGen(21, n_pu=20)
    plan = [None, {1: "no_header"}, {2: "bad_bx"}, {0: "bad_orbit"}, {0: "no_tlast"},
            {1: "extra_after_tlast"}, {2: "header_mid"}, None]
    events = source.events(len(plan))
    heads = [stim.frame(e.links, faults=f, source=e) for e, f in zip(events, plan)]
    stim.status_reads()
    env = await simulate(dut, stim)

    def z0_from(event, links):
        return find_vertex([t for k in links for t in event.links[k]], stim.cfg).z0

    # header missing on s_trk1: link dropped for the frame, not an alignment error
    expect_word(env, heads[1], z0=z0_from(events[1], (0, 2)), what="s_trk1 header missing")
    # wrong BX on s_trk2 and tlast missing on s_trk0: every track still used
    expect_word(env, heads[2], z0=z0_from(events[2], (0, 1, 2)), what="s_trk2 wrong BX")
    expect_word(env, heads[4], z0=z0_from(events[4], (0, 1, 2)), what="s_trk0 tlast missing")
    got = [counter(env, "end", CNT_ALIGN + k) for k in range(3)]
    env.expect(got == [1, 0, 1], f"ALIGN_TRK0..2 {got}")
    got = [counter(env, "end", CNT_PROTO + k) for k in range(3)]
    run = stim.run
    want = [run.counters_at(stim.placed("end.COUNT0").setup + 1)[CNT_PROTO + k] for k in range(3)]
    env.expect(got == want, f"PROTO_TRK0..2 {got}, model {want}")
    # the frame after the last one has no header on any link
    env.expect(got == [2, 3, 2], f"PROTO_TRK0..2 {got}")
    env.conclude()


# =============================================================================
# Runner
# =============================================================================
if __name__ == "__main__":
    run_bench("pv_top", ["tb_pvfind"])
