# =============================================================================
# tb_pv_config.py : tq_pvfind registers, configuration epochs and resets
# =============================================================================
import pathlib
import sys

import cocotb
import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from pvenv import Stimulus, gen, run_bench, simulate  # noqa: E402
from pvmodel import find_vertex  # noqa: E402
from pvmodel.config import (CNT_ALIGN, CNT_PROTO, CNT_TRK_SEL, CNT_VTX_SENT,  # noqa: E402
                            CTRL_CLEAR, CTRL_COMMIT, CTRL_RESYNC, FRAME)

track = gen.track

RESET_VALUES = {
    "ID": 0x54515056, "CTRL": 0, "REF_PORT": 0, "STATE": 0, "EVENT": 0, "ORBIT": 0,
    "ERR": 0, "VERSION": 0x100, "PT_MIN": 0x8, "PT_MAX": 0x200, "ETA_MAX": 0x226,
    "WINDOW": 0x3, "PEAK_MIN": 0x1, "ORBIT_LEN": 0x252,
}
UNMAPPED = (0x024, 0x0FC, 0x118, 0x1FC, 0x224, 0x300, 0xFFC)


def expect_reads(env, wanted):
    for key, value in wanted.items():
        seen = env.read_value(key)
        env.expect(seen == value, f"{key}: read {seen}, expected {value}")


def expect_errors(env, accesses, wanted):
    for access, error in zip(accesses, wanted):
        seen = None if access.seen is None else bool(access.seen["pslverr"])
        env.expect(seen == error, f"{access.describe()}: pslverr {seen}, expected {error}")


def spread(stim, bins, weights, link_of=None):
    """Tracks of the given weights in the given bins, dealt over the links."""
    links = [[], [], []]
    for n, (b, w) in enumerate(zip(bins, weights)):
        links[n % 3 if link_of is None else link_of].append(
            track(w, 0, (b << stim.cfg.bin_shift) - 512))
    return links


def hand_z0(stim, peak, weights):
    """Rounded weighted mean of a window starting at peak with the given bin weights."""
    shift = stim.cfg.bin_shift
    n = sum(k * w for k, w in enumerate(weights))
    return (peak << shift) - 512 + (1 << (shift - 1)) + (n << shift) // sum(weights)


# =============================================================================
# Register map and bus
# =============================================================================
@cocotb.test()
async def test_register_map(dut):
    """Reset values, unmapped offsets, RO writes, ignored address bits and pprot, strobes."""
    stim = Stimulus()
    wanted = {}
    for name, value in RESET_VALUES.items():
        stim.read(name, key=f"reset.{name}")
        wanted[f"reset.{name}"] = (value, False)
    for offset in UNMAPPED:
        stim.read(offset, key=f"unmapped.{offset:03x}")
        wanted[f"unmapped.{offset:03x}"] = (0, True)
    refused = [stim.write(offset, 0xFFFFFFFF) for offset in UNMAPPED[:3]]
    refused += [stim.write(name, 0x1) for name in ("ID", "LATENCY", "STATE", "EVENT", "ORBIT",
                                                    "VERSION")]
    stim.read(0x003, key="low.ID", prot=7)
    wanted["low.ID"] = (0x54515056, False)
    strobed = [stim.write("PEAK_MIN", 0x1234, strb=0x1), stim.write("PEAK_MIN", 0xAB00, strb=0x2),
               stim.write("ORBIT_LEN", 0x0000, strb=0x2), stim.write("WINDOW", 0x105, strb=0x2),
               stim.write("PT_MIN", 0xFFFF_C0FF, strb=0xC, prot=5),
               stim.write("CTRL", CTRL_COMMIT, strb=0xE)]
    stim.read("CTRL", key="strobe.CTRL")
    wanted["strobe.CTRL"] = (0, False)
    stim.read("PEAK_MIN", key="strobe.PEAK_MIN")
    stim.read("ORBIT_LEN", key="strobe.ORBIT_LEN")
    stim.read("WINDOW", key="strobe.WINDOW")
    stim.read("PT_MIN", key="strobe.PT_MIN")
    wanted.update({"strobe.PEAK_MIN": (0xAB34, False), "strobe.ORBIT_LEN": (0x52, False),
                   "strobe.WINDOW": (3, False), "strobe.PT_MIN": (0x8, False)})
    for name in ("ID", "LATENCY", "VERSION"):
        stim.read(name, key=f"again.{name}")
    wanted.update({"again.ID": (0x54515056, False), "again.VERSION": (0x100, False),
                   "again.LATENCY": (stim.cfg.latency, False)})
    env = await simulate(dut, stim)
    expect_reads(env, wanted)
    expect_errors(env, refused, [True] * len(refused))
    expect_errors(env, strobed, [False] * len(strobed))
    env.conclude()


@cocotb.test()
async def test_window_limits(dut):
    """W of 1 and of 4, writes of 0 and 5 refused, ORBIT_LEN and REF_PORT limits."""
    stim = Stimulus(orbit_len=4)
    limits = [stim.write("WINDOW", 0), stim.write("WINDOW", 5), stim.write("WINDOW", 8),
              stim.write("ORBIT_LEN", 3), stim.write("REF_PORT", 3), stim.write("ORBIT_LEN", 4),
              stim.write("WINDOW", 1), stim.write("REF_PORT", 2), stim.write("REF_PORT", 0)]
    stim.write("CTRL", CTRL_COMMIT)
    stim.read("WINDOW", key="staged.WINDOW")
    bins = [100, 101, 103]
    weights = [40, 30, 35]
    narrow = [stim.frame(spread(stim, bins, weights)) for _ in range(4)]
    # staged for the next orbit while the first runs
    stim.write("WINDOW", 4, done=narrow[0] + 20)
    stim.write("CTRL", CTRL_COMMIT, done=narrow[0] + 23)
    late = stim.write("WINDOW", 2, done=narrow[1] + 10)
    wide = [stim.frame(spread(stim, bins, weights)) for _ in range(4)]
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_errors(env, limits, [True, True, True, True, True, False, False, False, False])
    expect_errors(env, [late], [True])
    expect_reads(env, {"staged.WINDOW": (1, False)})
    for h in narrow:
        seen = env.word_of(h)
        env.expect(seen is not None and seen["z0"] == hand_z0(stim, 100, [40])
                   and seen["sum"] == 40, f"W 1 event: {seen}")
    for h in wide:
        seen = env.word_of(h)
        env.expect(seen is not None and seen["z0"] == hand_z0(stim, 100, [40, 30, 0, 35])
                   and seen["sum"] == 105, f"W 4 event: {seen}")
    env.conclude()


# =============================================================================
# Configuration epochs
# =============================================================================
@cocotb.test()
async def test_commit_in_flight(dut):
    """Commits with events in flight, staging writes mid-orbit and on the snapshot cycle."""
    stim = Stimulus(orbit_len=4, seed=9)
    stim.write("ORBIT_LEN", 4)
    stim.write("CTRL", CTRL_COMMIT)
    source = gen.EventGen(31, n_pu=30)
    heads = stim.events(source.events(4))

    # staging write refused mid-orbit while COMMIT is set, cancel, write again
    stim.write("PT_MIN", 40, done=heads[0] + 30)
    stim.write("CTRL", CTRL_COMMIT, done=heads[1] + 5)
    refused = stim.write("PT_MIN", 60, done=heads[1] + 20)
    stim.write("CTRL", 0, done=heads[1] + 30)
    again = stim.write("WINDOW", 2, done=heads[2] + 5)
    stim.write("CTRL", CTRL_COMMIT, done=heads[2] + 40)
    stim.read("STATE", first=heads[3] + 30, key="before.STATE")
    heads += stim.events(source.events(4))

    # the snapshot on cycle 1 of heads[4]: a staging write on it is refused, one
    # on the next cycle is accepted, and a COMMIT set on it waits an orbit
    on_snapshot = stim.write("PEAK_MIN", 50, done=heads[4] + 1)
    after = stim.write("PEAK_MIN", 50, done=heads[4] + 4)
    stim.read("STATE", first=heads[4] + 7, key="snap.STATE")
    stim.read("CTRL", first=heads[4] + 10, key="snap.CTRL")
    stim.write("CTRL", CTRL_COMMIT, done=heads[7] + FRAME + 1)
    heads += stim.events(source.events(8))
    stim.read("STATE", first=heads[8] + 5, key="third.STATE")
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_errors(env, [refused, again, on_snapshot, after], [True, False, True, False])
    expect_reads(env, {"before.STATE": (3, False), "snap.STATE": (2, False),
                       "snap.CTRL": (0, False), "third.STATE": (2, False)})
    epochs = [e.epoch for e in stim.run.events[:16]]
    env.expect(epochs == [1] * 4 + [0] * 4 + [0] * 4 + [1] * 4, f"model epochs {epochs}")
    env.conclude()


@cocotb.test()
async def test_orbit_len(dut):
    """Short orbits: BX stepping, wrap at 4096, ORBIT and EVENT counts, a new length."""
    stim = Stimulus(bx0=4084, orbit_len=4, gaps=False)
    stim.write("ORBIT_LEN", 4)
    stim.write("CTRL", CTRL_COMMIT)
    heads = [stim.frame([[track(40, 0, 8 * n)], [], []]) for n in range(6)]
    stim.write("ORBIT_LEN", 6, done=heads[1] + 10)
    stim.write("CTRL", CTRL_COMMIT, done=heads[1] + 13)
    stim.read("ORBIT", first=heads[3] + 2, key="first.ORBIT")
    stim.read("ORBIT", first=heads[4] + 2, key="second.ORBIT")
    stim.read("EVENT", first=heads[5] + 2, key="fifth.EVENT")
    stim.upstream["orbit_len"] = 6
    stim.upstream["pos"] = 2
    heads += [stim.frame([[track(40, 0, 8 * n)], [], []]) for n in range(6, 12)]
    stim.status_reads()
    env = await simulate(dut, stim)
    bx = [4084, 4090, 0, 6, 4084, 4090, 0, 6, 12, 18, 4084, 4090]
    for n, h in enumerate(heads):
        seen = env.word_of(h)
        env.expect(seen is not None and seen["bx"] == bx[n], f"event {n}: word {seen}, "
                   f"BX {bx[n]} expected")
    expect_reads(env, {"first.ORBIT": (0, False), "second.ORBIT": (1, False),
                       "fifth.EVENT": (5, False)})
    env.expect(env.read_data(f"end.COUNT{CNT_ALIGN}") == 0, "alignment errors in step")
    env.conclude()


# =============================================================================
# Alignment
# =============================================================================
async def align_on_port(dut, port, seed):
    """REF_PORT port with s_trk0 silent: no alignment on s_trk0, then alignment on port."""
    stim = Stimulus(seed=seed)
    source = gen.EventGen(41, n_pu=20)
    unaligned = [stim.frame(e.links, silent=(0,)) for e in source.events(2)]
    stim.read("STATE", first=unaligned[1] + 20, key="silent.STATE")
    stim.write("REF_PORT", port, done=unaligned[1] + 30)
    stim.restart(bx0=300)
    events = source.events(5)
    heads = [stim.frame(e.links, silent=(0,), source=e) for e in events]
    stim.read("REF_PORT", key="port.REF_PORT")
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_reads(env, {"silent.STATE": (0, False), "port.REF_PORT": (port, False)})
    for h in unaligned:
        env.expect(env.word_of(h) is None, "a word before alignment")
    for n, (h, e) in enumerate(zip(heads, events)):
        want = find_vertex(e.links[1] + e.links[2], stim.cfg)
        seen = env.word_of(h)
        env.expect((seen is None) == (not want.found) and
                   (seen is None or (seen["z0"], seen["bx"]) == (want.z0, 300 + 6 * n)),
                   f"event {n} on s_trk1 and s_trk2: word {seen}")
    env.expect(env.read_data(f"end.COUNT{CNT_PROTO}") >= 5, "s_trk0 silence not counted")
    env.conclude()


@cocotb.test()
async def test_ref_port(dut):
    """REF_PORT 2 with s_trk0 silent."""
    await align_on_port(dut, 2, seed=10)


@cocotb.test()
async def test_ref_port_1(dut):
    """REF_PORT 1 with s_trk0 silent."""
    await align_on_port(dut, 1, seed=11)


@cocotb.test()
async def test_resync(dut):
    """CTRL.RESYNC mid-event, headers without ORBIT ignored, then realignment."""
    stim = Stimulus(seed=11, bx0=12)
    source = gen.EventGen(51, n_pu=30)
    heads = stim.events(source.events(4))
    stim.write("CTRL", CTRL_RESYNC, done=heads[-1] + 30)
    stim.read("STATE", key="resync.STATE")
    ignored = stim.events(source.events(2))
    stim.read("STATE", key="ignored.STATE")
    stim.restart(bx0=500)
    again = stim.events(source.events(4))
    stim.read("EVENT", key="again.EVENT")
    stim.status_reads()
    env = await simulate(dut, stim)
    clear = heads[-1] + 31
    for n, h in enumerate(heads):
        whole = h + stim.cfg.latency < clear
        env.expect((env.word_of(h) is not None) == whole,
                   f"event {n} before the resync: word {'missing' if whole else 'not cut'}")
    for h in ignored:
        env.expect(env.word_of(h) is None, "a header without ORBIT aligned the block")
    for n, h in enumerate(again):
        seen = env.word_of(h)
        env.expect(seen is not None and seen["bx"] == 500 + 6 * n, f"realigned event {n}: {seen}")
    expect_reads(env, {"resync.STATE": (0, False), "ignored.STATE": (0, False)})
    env.expect(env.read_data("again.EVENT") == 3, f"EVENT {env.read_data('again.EVENT')}")
    env.conclude()


# =============================================================================
# Resets
# =============================================================================
async def word_cycle_reset(dut, lag):
    """aresetn from lag cycles after a word's cycle until the next header after it."""
    stim = Stimulus(seed=12)
    source = gen.EventGen(61, n_pu=30)
    stim.write("WINDOW", 2)
    stim.write("CTRL", CTRL_COMMIT)
    events = source.events(3)
    heads = stim.events(events)
    first = heads[1] + stim.cfg.latency + lag
    stim.areset(first, heads[2] + 2 * FRAME - first)
    # a header and an APB access on the first cycle after the reset
    stim.next = heads[2] + 2 * FRAME
    stim.restart(bx0=2000)
    stim.read("EVENT", first=first + 4, key="during.EVENT")
    stim.read(f"COUNT{CNT_VTX_SENT}", key="during.VTX_SENT")
    stim.read("STATE", setup=stim.next, key="after.STATE")
    stim.read("WINDOW", key="after.WINDOW")
    after = stim.events(source.events(3))
    stim.status_reads()
    env = await simulate(dut, stim)
    cfg = stim.cfg.updated(window=2)
    z0 = [find_vertex(e.tracks, cfg).z0 for e in events]
    seen = [env.word_of(h) for h in heads]
    env.expect(seen[0] is not None and seen[0]["z0"] == z0[0], f"event 0: {seen[0]}")
    if lag == 0:
        env.expect(seen[1] is not None and seen[1]["z0"] == z0[1],
                   f"word on the first reset cycle: {seen[1]}")
    else:
        env.expect(seen[1] is None, f"word after the reset began: {seen[1]}")
    env.expect(seen[2] is None, "word of an event in flight through the reset")
    env.expect(env.read_data("after.WINDOW") == 2, "staging lost through aresetn")
    env.expect(env.read_data("during.EVENT") == 0, "EVENT kept through aresetn")
    # the word on the first reset cycle leaves, but its VTX_SENT increment, a cycle
    # later, is still in the datapath when the reset clears it
    env.expect(env.read_data("during.VTX_SENT") == 1,
               f"VTX_SENT {env.read_data('during.VTX_SENT')} during aresetn")
    # aligned by the header on the first cycle after the reset, epoch of the commit
    env.expect(env.read_data("after.STATE") == 3, f"STATE {env.read_data('after.STATE')}")
    for n, h in enumerate(after):
        word = env.word_of(h)
        want = find_vertex(source_tracks(stim, h), cfg)
        env.expect(word is not None and (word["bx"], word["z0"]) == (2000 + 6 * n, want.z0),
                   f"realigned event {n}: {word}")
    env.conclude()


def source_tracks(stim, head):
    return stim.sources[head].tracks


@cocotb.test()
async def test_areset_on_word(dut):
    """aresetn asserted on the word's cycle: the word is still sent."""
    await word_cycle_reset(dut, 0)


@cocotb.test()
async def test_areset_before_word(dut):
    """aresetn asserted on the cycle before the word: no word."""
    await word_cycle_reset(dut, -1)


@cocotb.test()
async def test_areset_mid_event(dut):
    """aresetn alone mid-event under traffic keeps registers, banks and counters."""
    stim = Stimulus(seed=13, noise=True)
    source = gen.EventGen(71, n_pu=40)
    stim.write("WINDOW", 1)
    stim.write("CTRL", CTRL_COMMIT)
    heads = stim.events(source.events(3))
    stim.write("PT_MIN", 12, done=heads[1] + 5)
    stim.read(f"COUNT{CNT_TRK_SEL}", first=heads[2] + 18, key="before.TRK_SEL")
    stim.areset(heads[2] + 20, 3)
    stim.read(f"COUNT{CNT_TRK_SEL}", setup=heads[2] + 23, key="after.TRK_SEL")
    stim.read("PT_MIN", key="after.PT_MIN")
    stim.read("STATE", key="after.STATE")
    stim.silence(2)
    stim.restart(bx0=700)
    more = stim.events(source.events(4))
    stim.status_reads()
    env = await simulate(dut, stim)
    before = env.read_data("before.TRK_SEL")
    after = env.read_data("after.TRK_SEL")
    env.expect(before is not None and after is not None and 0 < before <= after,
               f"TRK_SEL {before} before and {after} after aresetn")
    env.expect(env.read_data("after.PT_MIN") == 12, "staging lost through aresetn")
    env.expect(env.read_data("after.STATE") == 1, f"STATE {env.read_data('after.STATE')}")
    env.expect(env.word_of(heads[1]) is not None, "word sent before aresetn missing")
    env.expect(env.word_of(heads[2]) is None, "word of an event cut by aresetn")
    cfg = stim.cfg.updated(window=1)
    for n, h in enumerate(more):
        word = env.word_of(h)
        want = find_vertex(source_tracks(stim, h), cfg)
        env.expect(word is not None and word["z0"] == want.z0, f"event {n} after aresetn: {word}")
    env.conclude()


@cocotb.test()
async def test_preset_mid_event(dut):
    """presetn alone mid-traffic: staging, COMMIT, REF_PORT and status return to reset."""
    stim = Stimulus(seed=14)
    source = gen.EventGen(81, n_pu=40)
    stim.write("WINDOW", 1)
    stim.write("CTRL", CTRL_COMMIT)
    heads = stim.events(source.events(2))
    stim.write("PEAK_MIN", 7, done=heads[0] + 10)
    stim.write("REF_PORT", 1, done=heads[0] + 13)
    stim.write("CTRL", CTRL_COMMIT, done=heads[0] + 16)
    # an access and a header on the first cycle after presetn
    stim.preset(heads[1] + 44, 4)
    stim.read("PEAK_MIN", setup=heads[1] + FRAME, key="after.PEAK_MIN")
    stim.read("CTRL", key="after.CTRL")
    stim.read("REF_PORT", key="after.REF_PORT")
    stim.read(f"COUNT{CNT_TRK_SEL}", key="after.TRK_SEL")
    more = stim.events(source.events(3))
    # a read held in its access phase by presetn completes after it
    stim.preset(more[1] + 22, 3)
    stim.held_read("ID", more[1] + 21, key="held.ID")
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_reads(env, {"after.PEAK_MIN": (1, False), "after.CTRL": (0, False),
                       "after.REF_PORT": (0, False), "held.ID": (0x54515056, False)})
    cfg = stim.cfg.updated(window=1)
    for n, h in enumerate(heads + more):
        word = env.word_of(h)
        want = find_vertex(source_tracks(stim, h), cfg)
        env.expect(word is not None and word["z0"] == want.z0,
                   f"event {n} through presetn: {word}")
    env.conclude()


@cocotb.test()
async def test_both_resets(dut):
    """Both resets together return the banks to their defaults with epoch 0."""
    stim = Stimulus(seed=15)
    source = gen.EventGen(91, n_pu=30)
    stim.write("WINDOW", 1)
    stim.write("CTRL", CTRL_COMMIT)
    heads = stim.events(source.events(2))
    # an access and an aligning header on the first cycle after the resets
    stim.both(heads[1] + 46, 2)
    stim.read("STATE", setup=heads[1] + FRAME, key="after.STATE")
    stim.read("WINDOW", key="after.WINDOW")
    stim.next = heads[1] + FRAME
    stim.restart(bx0=40)
    more = stim.events(source.events(3))
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_reads(env, {"after.STATE": (2, False), "after.WINDOW": (3, False)})
    for n, h in enumerate(more):
        word = env.word_of(h)
        want = find_vertex(source_tracks(stim, h), stim.cfg)
        env.expect(word is not None and word["z0"] == want.z0, f"event {n} after both: {word}")
    env.conclude()


# =============================================================================
# Status
# =============================================================================
@cocotb.test()
async def test_counters(dut):
    """Counters over APB: read and clear meeting an increment, W1C, CTRL.CLEAR."""
    stim = Stimulus(seed=16, gaps=False)
    z0 = 40
    heads = [stim.frame([[track(40, 0, z0, cycle=10)], [track(40, 0, z0, cycle=10)], []])]
    # TRK_SEL takes 2 on cycle 13 of the event
    stim.read(f"COUNT{CNT_TRK_SEL}", first=heads[0] + 13, key="meet.read")
    stim.read(f"COUNT{CNT_TRK_SEL}", first=heads[0] + 16, key="meet.after")
    heads.append(stim.frame([[track(40, 0, z0, cycle=10)], [], [track(40, 0, z0, cycle=10)]]))
    stim.write(f"COUNT{CNT_TRK_SEL}", 1, strb=0x1, done=heads[1] + 13)
    stim.read(f"COUNT{CNT_TRK_SEL}", first=heads[1] + 16, key="clear.after")
    stim.write(f"COUNT{CNT_TRK_SEL}", 1, strb=0x2, done=heads[1] + 20)
    stim.read(f"COUNT{CNT_TRK_SEL}", key="nostrobe.after")
    heads.append(stim.frame([[track(40, 0, z0)], [], []], bx=5))
    stim.read("ERR", first=heads[2] + 40, key="err.before")
    stim.write("ERR", 1 << CNT_ALIGN, done=heads[2] + 44)
    stim.read("ERR", first=heads[2] + 47, key="err.after")
    stim.write("CTRL", CTRL_CLEAR, done=heads[2] + 64)
    stim.read(f"COUNT{CNT_VTX_SENT}", first=heads[2] + 66, key="clear.VTX_SENT")
    stim.read("ERR", key="clear.ERR")
    heads.append(stim.frame([[track(40, 0, z0)], [], []]))
    stim.status_reads()
    env = await simulate(dut, stim)
    expect_reads(env, {"meet.read": (0, False), "meet.after": (2, False),
                       "clear.after": (2, False), "nostrobe.after": (2, False)})
    err_before = env.read_data("err.before")
    env.expect(err_before is not None and err_before & (1 << CNT_ALIGN),
               f"ERR {err_before} without the alignment bit")
    env.expect(env.read_data("err.after") is not None and
               not env.read_data("err.after") & (1 << CNT_ALIGN), "ERR bit 0 not cleared")
    env.expect(env.read_data("clear.VTX_SENT") == 1,
               f"VTX_SENT {env.read_data('clear.VTX_SENT')} after a clear meeting an increment")
    env.conclude()


@cocotb.test()
async def test_register_timing(dut):
    """Reads on the cycles around each register and counter change."""
    stim = Stimulus(orbit_len=4, gaps=False)
    stim.write("ORBIT_LEN", 4)
    stim.write("CTRL", CTRL_COMMIT)
    latency = stim.cfg.latency
    plain = [[track(40, 0, 0, cycle=10)], [], []]
    heads = [stim.frame(plain, bx=1 if n in (5, 6) else None) for n in range(17)]
    heads += [stim.frame([[], [], []]) for _ in range(3)]

    # (setup, access) in time order
    plan = []
    for orbit, window in enumerate((2, 1, 3, 2)):
        plan.append((heads[4 * orbit + 1] + 18, ("write", "WINDOW", window, None)))
        plan.append((heads[4 * orbit + 1] + 28, ("write", "CTRL", CTRL_COMMIT, None)))
    plan.append((heads[12], ("write", "PEAK_MIN", 2, "staged")))
    reads = {
        "event.0": ("EVENT", heads[2]), "event.1": ("EVENT", heads[3] + 1),
        "state.new": ("STATE", heads[4] + 1), "align.0": ("COUNT0", heads[5] + 2),
        "align.1": ("COUNT0", heads[6] + 3), "sel.0": ("COUNT8", heads[7] + 13),
        "ctrl.1": ("CTRL", heads[8] + 1), "ctrl.0": ("CTRL", heads[8] + 4),
        "sel.1": ("COUNT8", heads[9] + 14), "state.old": ("STATE", heads[16]),
        "novtx.0": ("COUNT6", heads[18] + latency + 1),
        "novtx.1": ("COUNT6", heads[19] + latency + 2),
    }
    plan += [(first - 1, ("read", name, None, key)) for key, (name, first) in reads.items()]
    for setup, (kind, name, value, key) in sorted(plan, key=lambda item: item[0]):
        if kind == "read":
            stim.read(name, setup=setup, key=key)
        else:
            access = stim.write(name, value, setup=setup, key=key)
            if key == "staged":
                staged = access
    stim.status_reads()
    env = await simulate(dut, stim)
    wanted = {"event.0": 1, "event.1": 3, "state.new": 2, "align.0": 0, "align.1": 2,
              "sel.0": 7, "ctrl.1": 1, "ctrl.0": 0, "sel.1": 10, "state.old": 2, "novtx.0": 1,
              "novtx.1": 3}
    for key, value in wanted.items():
        env.expect(env.read_data(key) == value, f"{key}: read {env.read_data(key)}, "
                   f"expected {value}")
    expect_errors(env, [staged], [False])
    env.conclude()


# =============================================================================
# Random traffic
# =============================================================================
FAULTS = ("no_header", "extra_after_tlast", "no_tlast", "bad_bx", "bad_orbit", "header_mid")
READABLE = ["CTRL", "REF_PORT", "STATE", "EVENT", "ORBIT", "ERR", "PT_MIN", "PT_MAX", "ETA_MAX",
            "WINDOW", "PEAK_MIN", "ORBIT_LEN"] + [f"COUNT{i}" for i in range(9)]
STAGED = {"PT_MIN": (0, 40), "PT_MAX": (100, 16383), "ETA_MAX": (300, 4095), "WINDOW": (0, 7),
          "PEAK_MIN": (0, 200)}


def random_stimulus(seed, frames=40):
    """Events, faults, register traffic and resets at random.

    Datapath resets and resyncs stay within cycles 2 to 46 of a frame, so none
    meets a snapshot on cycle 1.
    """
    rng = np.random.default_rng(seed)
    orbit_len = int(rng.integers(4, 9))
    stim = Stimulus(seed=seed, noise=True, bx0=int(rng.integers(0, 4096)), orbit_len=orbit_len)
    stim.write("ORBIT_LEN", orbit_len)
    stim.write("CTRL", CTRL_COMMIT)
    source = gen.EventGen(seed + 1000, n_pu=int(rng.integers(10, 60)))
    counts = {"faults": 0, "areset": 0, "preset": 0, "resync": 0, "accesses": 0}
    for _ in range(frames):
        faults = None
        if rng.random() < 0.2:
            faults = {int(rng.integers(0, 3)): FAULTS[int(rng.integers(0, len(FAULTS)))]}
            counts["faults"] += 1
        silent = (int(rng.integers(0, 3)),) if rng.random() < 0.05 else ()
        event = source.event()
        h = stim.frame(event.links, faults=faults, source=event, silent=silent)

        # register traffic inside the frame
        for _ in range(int(rng.integers(0, 5))):
            setup = max(stim.bus_free, h + int(rng.integers(0, 40)))
            if setup + 3 > h + FRAME:
                break
            kind = rng.random()
            if kind < 0.4:
                stim.read(READABLE[int(rng.integers(0, len(READABLE)))], setup=setup)
            elif kind < 0.65:
                name = list(STAGED)[int(rng.integers(0, len(STAGED)))]
                low, high = STAGED[name]
                stim.write(name, int(rng.integers(low, high + 1)), setup=setup)
            elif kind < 0.8:
                stim.write("CTRL", CTRL_COMMIT if rng.random() < 0.8 else 0, setup=setup)
            elif kind < 0.9:
                stim.write(f"COUNT{int(rng.integers(0, 9))}", 1, setup=setup)
            elif kind < 0.95:
                stim.write("ERR", int(rng.integers(0, 512)), strb=int(rng.integers(1, 4)),
                           setup=setup)
            else:
                stim.write("CTRL", CTRL_CLEAR, setup=setup)
            counts["accesses"] += 1

        # resets inside the frame
        draw = rng.random()
        if draw < 0.05:
            first = h + int(rng.integers(2, 43))
            stim.areset(first, int(rng.integers(1, 5)))
            counts["areset"] += 1
        elif draw < 0.1 and stim.bus_free < h + 40:
            first = max(stim.bus_free, h + int(rng.integers(2, 40)))
            length = int(rng.integers(1, 4))
            stim.preset(first, length)
            stim.bus_free = first + length
            counts["preset"] += 1
        elif draw < 0.13 and stim.bus_free < h + 40:
            setup = max(stim.bus_free, h + int(rng.integers(0, 40)))
            stim.write("CTRL", CTRL_RESYNC | CTRL_COMMIT, setup=setup)
            counts["resync"] += 1
    stim.status_reads()
    return stim, counts


@cocotb.test()
@cocotb.parametrize(seed=[3, 11, 29])
async def test_random_traffic(dut, seed):
    """Events, faults, register traffic and resets at random, all against the model."""
    stim, counts = random_stimulus(seed)
    env = await simulate(dut, stim)
    words = sum(1 for e in stim.run.events if e.sent)
    dut._log.info("random traffic seed %d: %d frames, %d events aligned, %d words, %s", seed,
                  len(stim.heads), len(stim.run.events), words, counts)
    env.expect(words >= 8, f"only {words} words in the random run")
    env.conclude()


# =============================================================================
# Runner
# =============================================================================
if __name__ == "__main__":
    run_bench("pv_config", ["tb_pv_config"])
