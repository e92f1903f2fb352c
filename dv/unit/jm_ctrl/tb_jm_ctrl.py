# =============================================================================
# tb_jm_ctrl.py : tq_jm_ctrl schedule, alignment, register and status bench
# =============================================================================
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event as Trigger
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from jm_ctrl_model import (  # noqa: E402
    ADDR, BX_W, COUNTERS, CTRL_CLEAR, CTRL_COMMIT, CTRL_RESYNC, FRAME, LATENCY, MASK32, NCOUNT,
    NSTREAM, REG, STAGING, T_HDR, T_LOAD, T_MET_START, T_RANK, T_TAKE, JmCtrlModel, count_addr,
    default_config, get, pack_config, tqrun)

WORD_MASK = (1 << 64) - 1
BX_MASK = (1 << BX_W) - 1
ORBIT_BIT = 1 << 12
FLAG_LSB = 13


# =============================================================================
# Stimulus
# =============================================================================
class Frames:
    """Header beats of the three streams as stage 1 of tq_jm_ingress shows them.

    start is the stage-1 cycle of the first header.  The source keeps its own
    orbit: an orbit starts with BX orbit_bx and every event adds 6.  faults
    maps an event index to per-stream changes: missing, bx (added), flip (bit
    index), orbit (flag toggled) and flags (bits 15:13 set).
    """

    def __init__(self, start, orbit_len, orbit_bx, pos=0, upper=0, count=None):
        self.start = start
        self.orbit_len = orbit_len
        self.orbit_bx = orbit_bx
        self.pos = pos
        self.upper = upper
        self.count = count
        self.faults = {}

    def index(self, cycle):
        if cycle < self.start or (cycle - self.start) % FRAME:
            return None
        n = (cycle - self.start) // FRAME
        if self.count is not None and n >= self.count:
            return None
        return n

    def word(self, n):
        pos = (self.pos + n) % self.orbit_len
        bx = (self.orbit_bx + 6 * pos) & BX_MASK
        return bx | (ORBIT_BIT if pos == 0 else 0) | (self.upper << 16 & WORD_MASK)

    def at(self, cycle):
        n = self.index(cycle)
        if n is None:
            return None
        base = self.word(n)
        fault = self.faults.get(n, {})
        seen = 0
        words = []
        for s in range(NSTREAM):
            w = base
            if s in fault.get("bx", {}):
                w = (w & ~BX_MASK) | ((w + fault["bx"][s]) & BX_MASK)
            if s in fault.get("orbit", ()):
                w ^= ORBIT_BIT
            if s in fault.get("flip", {}):
                w ^= 1 << fault["flip"][s]
            w |= fault.get("flags", {}).get(s, 0) << FLAG_LSB
            words.append(w & WORD_MASK)
            if s not in fault.get("missing", ()):
                seen |= 1 << s
        return seen, words


class Harness:
    """Drives every non-APB input each cycle, steps the model and compares."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = JmCtrlModel()
        self.cycle = 0
        self.aresetn = 0
        self.presetn = 0
        self.frames = None
        self.proto_rate = 0.0
        self.stat_rate = 0.0
        self.plan = {}
        self.errors = []
        self.compared = 0
        self.hdrs = []
        self.strobes = {"met_start": [], "cone_load": [], "os_rank": [], "take": []}
        self.loads = []
        self.ranks = []
        self.active = []
        self.dp_low = []
        self.done = []
        self.tick = Trigger()
        bus = ApbBus.from_prefix(dut, None, optional_signals=["penable", "pstrb", "pprot",
                                                              "pslverr"])
        self.apb = ApbMaster(bus, dut.clk, timeout_max=64)
        self.apb.return_int = True
        # responses seen by this one are checked by the model only
        bus = ApbBus.from_prefix(dut, None, optional_signals=["penable", "pstrb", "pprot"])
        self.apb_free = ApbMaster(bus, dut.clk, timeout_max=64)
        self.apb_free.return_int = True

    # -------------------------------------------------------------------------
    # Per-cycle inputs
    # -------------------------------------------------------------------------
    def drive(self):
        dut = self.dut
        rng = self.rng
        c = self.cycle
        plan = self.plan.pop(c, {})
        dut.aresetn.value = plan.get("aresetn", self.aresetn)
        dut.presetn.value = plan.get("presetn", self.presetn)

        # idle cycles carry junk words with no header flag
        seen = 0
        flat = rng.getrandbits(64 * NSTREAM)
        beat = self.frames.at(c) if self.frames else None
        if beat:
            seen, words = beat
            flat = sum(w << (64 * s) for s, w in enumerate(words))
        dut.ing_hdr_seen.value = plan.get("ing_hdr_seen", seen)
        dut.ing_hdr_word.value = plan.get("ing_hdr_word", flat)

        proto = 0
        for s in range(NSTREAM):
            proto |= int(rng.random() < self.proto_rate) << s
        dut.ing_proto_err.value = plan.get("ing_proto_err", proto)
        for name in ("os_stat_jet_trunc", "os_stat_jet_sat", "os_stat_met_sat"):
            getattr(dut, name).value = plan.get(name, int(rng.random() < self.stat_rate))
        for name, value in plan.items():
            if name.startswith("p") and name != "presetn":
                getattr(dut, name).value = value

    # -------------------------------------------------------------------------
    # Sample and compare
    # -------------------------------------------------------------------------
    def sample_inputs(self):
        names = ["aresetn", "presetn", "psel", "penable", "pwrite", "paddr", "pwdata", "pstrb",
                 "ing_hdr_seen", "ing_hdr_word", "ing_proto_err", "os_stat_jet_trunc",
                 "os_stat_jet_sat", "os_stat_met_sat"]
        return {n: int(getattr(self.dut, n).value) for n in names}

    def check(self, name, got, want):
        if got != want:
            self.errors.append(f"cycle {self.cycle}: {name} = {got:#x}, expected {want:#x}")

    def compare(self, exp):
        dut = self.dut

        def got(n):
            return int(getattr(dut, n).value)

        self.compared += 1
        for n in ("dp_rst_n", "ing_active", "epoch", "cfg_bank0", "cfg_bank1", "met_start",
                  "cone_load", "os_rank", "pready", "pslverr", "prdata"):
            self.check(n, got(n), exp[n])
        if exp["ing_active"]:
            self.check("ing_beat", got("ing_beat"), exp["ing_beat"])
            self.active.append((self.cycle, exp["ing_beat"]))
        if exp["cone_load"]:
            self.check("cone_load_sel", got("cone_load_sel"), exp["cone_load_sel"])
            self.check("cone_load_tag", got("cone_load_tag"), exp["cone_load_tag"])
            self.loads.append((self.cycle, exp["cone_load_tag"], exp["cone_load_sel"]))
        if exp["os_rank"]:
            self.check("os_rank_sel", got("os_rank_sel"), exp["os_rank_sel"])
            self.check("os_hinfo", got("os_hinfo"), exp["os_hinfo"])
            self.ranks.append((self.cycle, exp["os_hinfo"], exp["os_rank_sel"]))
        for name in self.strobes:
            if exp[name]:
                self.strobes[name].append(self.cycle)
        if exp["hdr"] is not None:
            self.hdrs.append((self.cycle, exp["hdr"]))
        if not exp["dp_rst_n"]:
            self.dp_low.append(self.cycle)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await FallingEdge(dut.clk)
            inputs = self.sample_inputs()
            synced = self.model.synced
            self.model.cycle = self.cycle
            exp = self.model.step(inputs)
            if synced:
                self.compare(exp)
                if exp["pready"]:
                    self.done.append((self.cycle, inputs["pwrite"], inputs["paddr"],
                                      exp["pslverr"], exp["prdata"]))
            self.tick.set()
            self.tick = Trigger()

    # -------------------------------------------------------------------------
    # Test helpers
    # -------------------------------------------------------------------------
    async def cycles(self, n=1):
        target = self.cycle + n
        while self.cycle < target:
            await self.tick.wait()

    async def until(self, cycle):
        while self.cycle < cycle:
            await self.tick.wait()

    def script_apb(self, complete, write, addr, data=0, strb=0xF):
        """APB access planned to complete on cycle complete."""
        setup = complete - 2
        base = dict(psel=1, pwrite=int(write), paddr=addr, pwdata=data, pstrb=strb if write else 0)
        self.plan.setdefault(setup, {}).update(base, penable=0)
        self.plan.setdefault(setup + 1, {}).update(base, penable=1)
        self.plan.setdefault(setup + 2, {}).update(base, penable=1)
        self.plan.setdefault(setup + 3, {}).update(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0,
                                                   pstrb=0)

    def script_hold(self, setup, last, write, addr, data=0, strb=0xF):
        """APB access with its access phase held from setup + 1 to last."""
        base = dict(psel=1, pwrite=int(write), paddr=addr, pwdata=data, pstrb=strb if write else 0)
        self.plan.setdefault(setup, {}).update(base, penable=0)
        for c in range(setup + 1, last + 1):
            self.plan.setdefault(c, {}).update(base, penable=1)
        self.plan.setdefault(last + 1, {}).update(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0,
                                                  pstrb=0)

    def result(self, cycle):
        for c, _, _, err, data in self.done:
            if c == cycle:
                return err, data
        return None

    def event_at(self, cycle):
        for c, ev in self.hdrs:
            if c == cycle:
                return ev
        return None

    def finish(self, min_events=0):
        for e in self.errors[:20]:
            self.dut._log.error(e)
        assert not self.errors, f"{len(self.errors)} mismatches against the model"
        assert self.compared > 0, "nothing compared"
        if min_events:
            assert len(self.hdrs) >= min_events, f"only {len(self.hdrs)} events"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 3125, unit="ps", period_high=1562).start())
    h = Harness(dut, seed)
    for n in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
        getattr(dut, n).value = 0
    cocotb.start_soon(h.run())
    h.aresetn = 0
    h.presetn = 0
    await h.cycles(3)
    h.aresetn = 1
    h.presetn = 1
    await h.cycles(2)
    return h


def next_orbit_start(h, after):
    """Header cycle of the first orbit-start event at or after cycle after."""
    m = h.model
    ev = m.newest
    pos, start = ev.pos, ev.h
    olen = m.banks[m.epoch]["ORBIT_LEN"]
    while True:
        pos = 0 if pos + 1 == olen else pos + 1
        start += FRAME
        if pos == 0 and start >= after:
            return start


async def commit_config(h, **items):
    for name, value in items.items():
        await h.apb.write(ADDR[name], value)
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)


async def read_count(h, name):
    return await h.apb.read(count_addr(name))


def bit(name):
    return 1 << COUNTERS.index(name)


# =============================================================================
# Tests: schedule and alignment
# =============================================================================
@cocotb.test()
async def test_schedule_offsets(dut):
    """Every strobe of every aligned event at its fixed cycle."""
    h = await start(dut, 1)
    src = h.cycle + 20
    # two headers before the orbit start do not align
    h.frames = Frames(src, 594, 100, pos=592)
    h.proto_rate = 0.02
    h.stat_rate = 0.3
    await h.until(src + 2 * FRAME - 1)
    assert not h.hdrs and not h.active, "aligned without an orbit-start header"
    await h.cycles(12 * FRAME)
    align = src + 2 * FRAME
    headers = [c for c, _ in h.hdrs]
    assert headers[0] == align, f"aligned on {headers[0]}, expected {align}"
    assert headers == [align + FRAME * k for k in range(len(headers))]
    assert h.hdrs[0][1].bx == 100 and h.hdrs[0][1].number == 0
    assert h.active[0] == (align, 0), "ing_active and beat 0 on the aligning cycle"
    assert (align + FRAME - 1, FRAME - 1) in h.active

    # cycle 1 of an event is its header cycle
    for name, time in (("met_start", T_MET_START), ("cone_load", T_LOAD),
                       ("os_rank", T_RANK), ("take", T_TAKE)):
        want = [c + time - T_HDR for c in headers if c + time - T_HDR <= h.cycle]
        got = h.strobes[name]
        assert got == want, f"{name} on {got[:4]}..., expected {want[:4]}..."
    for n, (c, t, sel) in enumerate(h.loads):
        assert t & 0xFF == n & 0xFF and sel == n & 1
    for n, (c, info, sel) in enumerate(h.ranks):
        assert get(info, "TQJ_HINFO_EVNUM") == n and sel == n & 1
        assert get(info, "TQJ_HINFO_BX") == (100 + 6 * n) & BX_MASK
        assert get(info, "TQJ_HINFO_ORBIT") == int(n == 0)
    h.finish(min_events=12)


@cocotb.test()
async def test_alignment_rules(dut):
    """Only an s_pf0 orbit-start header aligns, and only once."""
    h = await start(dut, 2)
    c = h.cycle + 5
    # orbit-start headers on s_pf1 and s_pf2 alone, and an s_pf0 header
    # without the flag
    h.plan[c] = dict(ing_hdr_seen=0b110, ing_hdr_word=(ORBIT_BIT << 64) | (ORBIT_BIT << 128))
    h.plan[c + 3] = dict(ing_hdr_seen=0b001, ing_hdr_word=0x123)
    h.plan[c + 7] = dict(ing_hdr_seen=0b111, ing_hdr_word=ORBIT_BIT << 64)
    await h.until(c + 10)
    assert not h.hdrs and not h.active
    assert await h.apb.read(ADDR["STATE"]) & 2 == 0

    # s_pf0 alone aligns, the other streams missing
    a = h.cycle + 4
    h.plan[a] = dict(ing_hdr_seen=0b001, ing_hdr_word=ORBIT_BIT | 0x7FF)
    # a later orbit-start header in mid-frame changes nothing
    h.plan[a + 20] = dict(ing_hdr_seen=0b111,
                          ing_hdr_word=sum((ORBIT_BIT | 5) << (64 * s) for s in range(3)))
    await h.until(a + 3 * FRAME + 2)
    assert [c for c, _ in h.hdrs] == [a, a + FRAME, a + 2 * FRAME, a + 3 * FRAME]
    ev = h.hdrs[0][1]
    assert ev.bx == 0x7FF and ev.align == [False, True, True]
    assert await h.apb.read(ADDR["STATE"]) & 2 == 2
    assert await read_count(h, "ALIGN_PF0") == 3, "three events after the first lack s_pf0"
    assert await read_count(h, "ALIGN_PF1") == 4
    beats = [b for c, b in h.active if a <= c < a + FRAME]
    assert beats == list(range(FRAME))
    h.finish(min_events=4)


@cocotb.test()
async def test_orbit_counters(dut):
    """BX, orbit flag and counters over 4-event orbits and the BX wrap."""
    h = await start(dut, 3)
    await commit_config(h, ORBIT_LEN=4)
    h.frames = Frames(h.cycle + 10, 4, 4090)
    await h.cycles(14 * FRAME)
    events = [ev for _, ev in h.hdrs]
    assert len(events) >= 12
    for n, ev in enumerate(events):
        assert ev.number == n
        assert ev.bx == (4090 + 6 * (n % 4)) % 4096, f"event {n} bx {ev.bx}"
        assert ev.orbit == int(n % 4 == 0)
        assert ev.orbit_count == n // 4
        assert not any(ev.align), f"event {n} flagged"
        assert ev.epoch == 1, "the aligning snapshot flips the epoch"
    assert await h.apb.read(ADDR["ORBIT"]) == events[-1].orbit_count
    assert await h.apb.read(ADDR["EVENT"]) == events[-1].number

    # ORBIT with the cycle before an orbit start, and its header cycle, as
    # first access cycle
    orbits = h.model.newest.orbit_count
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, False, ADDR["ORBIT"])
    snap2 = next_orbit_start(h, snap + 1)
    h.script_apb(snap2 + 1, False, ADDR["ORBIT"])
    await h.until(snap2 + 3)
    assert h.result(snap) == (0, orbits)
    assert h.result(snap2 + 1) == (0, orbits + 2)
    h.finish(min_events=12)


@cocotb.test()
async def test_silent_source(dut):
    """Counters run on with the source silent, and every event is scheduled."""
    h = await start(dut, 4)
    await commit_config(h, ORBIT_LEN=5)
    h.frames = Frames(h.cycle + 6, 5, 3000, count=2)
    h.proto_rate = 0.01
    await h.cycles(12 * FRAME)
    events = [ev for _, ev in h.hdrs]
    assert len(events) >= 11
    for n, ev in enumerate(events):
        assert ev.bx == (3000 + 6 * (n % 5)) % 4096 and ev.orbit == int(n % 5 == 0)
        assert ev.align == ([False] * 3 if n < 2 else [True] * 3)
    assert len(h.strobes["os_rank"]) >= 8
    assert await read_count(h, "ALIGN_PF2") == len(
        [c for c, _ in h.hdrs if c + 1 <= h.cycle]) - 2
    h.finish(min_events=11)


# =============================================================================
# Tests: header checks
# =============================================================================
@cocotb.test()
async def test_header_checks(dut):
    """Missing, shifted, flipped and mismatched headers on each stream."""
    h = await start(dut, 5)
    await commit_config(h, ORBIT_LEN=6)
    f = Frames(h.cycle + 8, 6, 1000, upper=0x123456789A)
    cases = {
        0: dict(missing={1}),                  # missing s_pf1 on the aligning event
        1: dict(bx={0: 6}),                    # s_pf0 BX off, s_pf1/2 differ from it
        2: dict(bx={1: 1}),                    # s_pf1 BX off
        3: dict(orbit={2}),                    # s_pf2 claims an orbit start
        4: dict(flip={1: 63}),                 # an unused bit differs
        5: dict(missing={0}, bx={1: 6}),       # s_pf0 missing, s_pf1 checked alone
        6: dict(missing={0, 1, 2}, orbit={0}),  # orbit start without headers
        7: dict(flags={0: 1}, missing={2}),    # flag on s_pf0 only
        8: dict(flags={0: 2, 1: 2, 2: 2}),     # same flags everywhere
        9: dict(missing={1}, flags={1: 7}),    # flags of a missing header
        10: dict(flip={0: 40}),                # s_pf0 differs from both, checked alone
        11: dict(orbit={0, 1, 2}),             # all streams drop the orbit flag
    }
    f.faults = cases
    h.frames = f
    await h.cycles(13 * FRAME + T_RANK)
    want = {
        0: [False, True, False],
        1: [True, True, True],
        2: [False, True, False],
        3: [False, False, True],
        4: [False, True, False],
        5: [True, True, False],
        6: [True, True, True],
        7: [False, True, True],
        8: [False, False, False],
        9: [False, True, False],
        10: [False, True, True],
        11: [True, True, True],
    }
    flags = {7: 1, 8: 2, 9: 0}
    events = [ev for _, ev in h.hdrs]
    for n, bad in want.items():
        ev = events[n]
        assert ev.align == bad, f"event {n}: {ev.align}, expected {bad}"
        assert ev.bx == (1000 + 6 * (n % 6)) & BX_MASK and ev.orbit == int(n % 6 == 0)
        got = ev.vtx_miss | ev.in_trunc << 1 | ev.link_err << 2
        assert got == flags.get(n, 0), f"event {n} flags {got}"
    infos = [info for _, info, _ in h.ranks]
    for n, bad in want.items():
        assert get(infos[n], "TQJ_HINFO_ALIGN") == int(any(bad))
        assert get(infos[n], "TQJ_HINFO_BX") == (1000 + 6 * (n % 6)) & BX_MASK
        assert get(infos[n], "TQJ_HINFO_ORBIT") == int(n % 6 == 0)
    for s in range(NSTREAM):
        total = sum(bad[s] for bad in want.values())
        assert await read_count(h, f"ALIGN_PF{s}") == total, f"ALIGN_PF{s}"
    assert await h.apb.read(ADDR["ERR"]) == 0b111
    h.finish(min_events=13)


@cocotb.test()
async def test_proto_flag_window(dut):
    """Protocol errors on cycles 2 to 49 mark their own event only."""
    h = await start(dut, 6)
    f = Frames(h.cycle + 4, 594, 0)
    h.frames = f
    await h.cycles(2)
    a = f.start
    # event 0: cycle 2 (beat 0); event 1: cycle 49 of event 1 (beat 47);
    # event 2: none; event 3: cycle 1 of event 3 belongs to event 2
    h.plan[a + 1] = dict(ing_proto_err=0b001)
    h.plan[a + FRAME + 48] = dict(ing_proto_err=0b100)
    h.plan[a + 3 * FRAME] = dict(ing_proto_err=0b010)
    h.plan[a + 4 * FRAME + 1] = dict(ing_proto_err=0b011)
    await h.until(a + 4 * FRAME + T_RANK + 2)
    infos = [get(info, "TQJ_HINFO_PROTO") for _, info, _ in h.ranks]
    assert infos[:5] == [1, 1, 1, 0, 1], infos
    assert await read_count(h, "PROTO_PF0") == 2
    assert await read_count(h, "PROTO_PF1") == 2
    assert await read_count(h, "PROTO_PF2") == 1
    h.finish(min_events=5)


# =============================================================================
# Tests: configuration snapshot
# =============================================================================
@cocotb.test()
async def test_snapshot_on_orbit_start(dut):
    """A commit mid-orbit lands on the next orbit start by the counters."""
    h = await start(dut, 7)
    await commit_config(h, ORBIT_LEN=4)
    f = Frames(h.cycle + 4, 4, 0)
    h.frames = f
    await h.cycles(FRAME + 30)
    assert h.model.epoch == 1
    bank1 = pack_config(h.model.banks[1])
    await commit_config(h, SEED_THR=0x3FFF, CONE_R=127, JET_THR=0xFFFF, ETA_MAX=0xFFF)
    # the next input header claims an orbit start, which must not snapshot
    n = (h.cycle - f.start) // FRAME + 1
    f.faults[n] = dict(orbit={0, 1, 2})
    snap = next_orbit_start(h, h.cycle + 1)
    await h.until(snap - 1)
    assert h.model.epoch == 1 and int(dut.epoch.value) == 1
    await h.until(snap + 1)
    ev = h.event_at(snap)
    assert ev.snapshot and ev.epoch == 0
    assert int(dut.epoch.value) == 0
    assert int(dut.cfg_bank1.value) == bank1, "bank in use written"
    want = dict(default_config(), SEED_THR=0x3FFF, CONE_R=127, JET_THR=0xFFFF, ETA_MAX=0xFFF,
                ORBIT_LEN=4)
    assert int(dut.cfg_bank0.value) == pack_config(want)
    assert await h.apb.read(ADDR["CTRL"]) == 0
    assert await h.apb.read(ADDR["STATE"]) == 2
    epochs = [ev.epoch for c, ev in h.hdrs]
    assert epochs[-1] == 0 and all(e == 1 for e in epochs[:-1])
    await h.cycles(5 * FRAME)
    assert all(ev.epoch == 0 for c, ev in h.hdrs if c >= snap)
    assert all((t >> 8) == (1 if c - T_LOAD + T_HDR < snap else 0) for c, t, _ in h.loads)
    h.finish(min_events=6)


@cocotb.test()
async def test_snapshot_orbit_len(dut):
    """A new orbit length applies from the orbit that takes the snapshot."""
    h = await start(dut, 8)
    await commit_config(h, ORBIT_LEN=5)
    h.frames = Frames(h.cycle + 4, 5, 40)
    await h.cycles(2 * FRAME)
    await commit_config(h, ORBIT_LEN=7)
    snap = next_orbit_start(h, h.cycle + 1)
    await h.until(snap + 16 * FRAME)
    events = [ev for c, ev in h.hdrs if c >= snap]
    assert [ev.pos for ev in events[:15]] == [0, 1, 2, 3, 4, 5, 6] * 2 + [0]
    assert [ev.bx for ev in events[:8]] == [40, 46, 52, 58, 64, 70, 76, 40]
    h.finish(min_events=16)


@cocotb.test()
async def test_snapshot_same_cycle(dut):
    """COMMIT set and clear, and staging writes, completing on the snapshot cycle."""
    h = await start(dut, 9)
    await commit_config(h, ORBIT_LEN=4)
    h.frames = Frames(h.cycle + 4, 4, 0)
    await h.cycles(2 * FRAME)

    # COMMIT set on the snapshot cycle waits for the next orbit start
    await h.apb.write(ADDR["JET_THR"], 44)
    epoch = h.model.epoch
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, True, ADDR["CTRL"], CTRL_COMMIT)
    await h.until(snap + 2)
    assert h.result(snap) == (0, 0)
    assert not h.event_at(snap).snapshot and h.model.commit == 1
    snap2 = next_orbit_start(h, snap + 1)
    await h.until(snap2 + 1)
    assert h.event_at(snap2).snapshot and h.model.commit == 0
    assert h.model.banks[h.model.epoch]["JET_THR"] == 44 and h.model.epoch != epoch

    # a staging write on the snapshot cycle is refused, on the next accepted
    await h.apb.write(ADDR["JET_THR"], 55)
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, True, ADDR["JET_THR"], 66)
    h.script_apb(snap + 4, True, ADDR["JET_THR"], 77)
    await h.until(snap + 6)
    assert h.result(snap) == (1, 0)
    assert h.result(snap + 4) == (0, 0)
    assert h.model.banks[h.model.epoch]["JET_THR"] == 55
    assert await h.apb.read(ADDR["JET_THR"]) == 77

    # a COMMIT clear on the snapshot cycle does not cancel it
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
    epoch = h.model.epoch
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, True, ADDR["CTRL"], 0)
    await h.until(snap + 2)
    assert h.event_at(snap).snapshot and h.model.epoch != epoch
    assert h.model.banks[h.model.epoch]["JET_THR"] == 77

    # STATE read with the cycle before the snapshot, and the snapshot cycle,
    # as first access cycle; one master cannot do both on one snapshot
    for lead in (1, 0):
        await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
        old = h.model.epoch
        snap = next_orbit_start(h, h.cycle + 10)
        h.script_apb(snap + 1 - lead, False, ADDR["STATE"])
        await h.until(snap + 3)
        want = old if lead else 1 - old
        assert h.result(snap + 1 - lead) == (0, want | 2), f"STATE read {lead} before"

    # EVENT with the cycle before a header, and the header cycle, as first
    # access cycle
    nxt = h.model.newest.h + FRAME
    number = h.model.newest.number
    h.script_apb(nxt, False, ADDR["EVENT"])
    h.script_apb(nxt + FRAME + 1, False, ADDR["EVENT"])
    await h.until(nxt + FRAME + 3)
    assert h.result(nxt) == (0, number)
    assert h.result(nxt + FRAME + 1) == (0, number + 2)
    h.finish(min_events=10)


@cocotb.test()
async def test_rewrite_without_commit(dut):
    """Staging rewritten across orbit starts changes no bank until committed."""
    h = await start(dut, 10)
    await commit_config(h, ORBIT_LEN=4)
    h.frames = Frames(h.cycle + 4, 4, 0)
    await h.cycles(FRAME)
    banks = (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value))
    for k in range(12):
        await h.apb.write(ADDR["SEED_THR"], 100 + k)
        await h.apb.write(ADDR["ETA_MAX"], 200 + k)
        await h.cycles(40)
    assert (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value)) == banks
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
    snap = next_orbit_start(h, h.cycle + 1)
    await h.until(snap + 2)
    cfg = h.model.banks[h.model.epoch]
    assert cfg["SEED_THR"] == 111 and cfg["ETA_MAX"] == 211
    h.finish(min_events=6)


# =============================================================================
# Tests: registers
# =============================================================================
@cocotb.test()
async def test_register_map(dut):
    """Reset values, read-back, byte strobes and read-only values."""
    h = await start(dut, 11)
    apb = h.apb
    for name, (offset, _, reset) in REG.items():
        assert await apb.read(offset) == reset, name
    for i in range(NCOUNT):
        assert await apb.read(count_addr(COUNTERS[i])) == 0
    rng = random.Random(11)
    widths = {"SEED_THR": 14, "CONE_R": 7, "JET_THR": 16, "ETA_MAX": 12, "ORBIT_LEN": 10}
    for name in STAGING:
        for _ in range(3):
            value = rng.getrandbits(32) & ~0x80
            if name == "ORBIT_LEN":
                value |= 4
            await apb.write(ADDR[name], value)
            assert await apb.read(ADDR[name]) == value & ((1 << widths[name]) - 1), name
    # paddr[1:0] is ignored
    await apb.write(ADDR["JET_THR"] | 3, 0x1234)
    assert await apb.read(ADDR["JET_THR"] | 1) == 0x1234
    # byte strobes
    await apb.write(ADDR["ETA_MAX"], 0x0155)
    await apb.write(ADDR["ETA_MAX"], 0x0A00, strb=0x2)
    assert await apb.read(ADDR["ETA_MAX"]) == 0xA55
    await apb.write(ADDR["ETA_MAX"], 0x07AA, strb=0x1)
    assert await apb.read(ADDR["ETA_MAX"]) == 0xAAA
    await apb.write(ADDR["ETA_MAX"], 0xFFFF, strb=0xC)
    assert await apb.read(ADDR["ETA_MAX"]) == 0xAAA
    # CTRL command bits read 0, COMMIT reads back
    await apb.write(ADDR["CTRL"], CTRL_COMMIT | CTRL_CLEAR)
    assert await apb.read(ADDR["CTRL"]) == CTRL_COMMIT
    await apb.write(ADDR["CTRL"], 0, strb=0xE)
    assert await apb.read(ADDR["CTRL"]) == CTRL_COMMIT, "CTRL byte 0 not selected"
    await apb.write(ADDR["CTRL"], 0)
    assert await apb.read(ADDR["CTRL"]) == 0
    await h.cycles(4)
    h.finish()


@cocotb.test()
async def test_refusals(dut):
    """Every pslverr case, and a refused write changes nothing."""
    h = await start(dut, 12)
    apb = h.apb
    for name in ("ID", "LATENCY", "STATE", "EVENT", "ORBIT", "VERSION"):
        offset, _, reset = REG[name]
        await apb.write(offset, ~reset & MASK32, error_expected=True)
        assert await apb.read(offset) == reset, name
    for offset in (0x00C, 0x024, 0x0FC, 0x114, 0x1FC, 0x224, 0x300, 0xFFC):
        assert await apb.read(offset, error_expected=True) == 0
        await apb.write(offset, MASK32, error_expected=True)

    # limits apply to the field after the byte strobes
    await apb.write(ADDR["CONE_R"], 127)
    await apb.write(ADDR["CONE_R"], 128, error_expected=True)
    await apb.write(ADDR["CONE_R"], 0xFF, error_expected=True)
    await apb.write(ADDR["CONE_R"], 0x80, strb=0x1, error_expected=True)
    await apb.write(ADDR["CONE_R"], 0x8000, strb=0x2)
    await apb.write(ADDR["CONE_R"], 0x0180, strb=0x2)
    assert await apb.read(ADDR["CONE_R"]) == 127
    await apb.write(ADDR["ORBIT_LEN"], 4)
    await apb.write(ADDR["ORBIT_LEN"], 3, error_expected=True)
    await apb.write(ADDR["ORBIT_LEN"], 0x400, error_expected=True)
    await apb.write(ADDR["ORBIT_LEN"], 0x103)
    await apb.write(ADDR["ORBIT_LEN"], 0, strb=0x2, error_expected=True)
    await apb.write(ADDR["ORBIT_LEN"], 0x0300, strb=0x2)
    assert await apb.read(ADDR["ORBIT_LEN"]) == 0x303

    # staging refused while COMMIT is set, accepted after a cancel; no
    # header arrives, so nothing clears COMMIT
    await apb.write(ADDR["CTRL"], CTRL_COMMIT)
    for name in STAGING:
        before = await apb.read(ADDR[name])
        await apb.write(ADDR[name], before ^ 1, error_expected=True)
        assert await apb.read(ADDR[name]) == before, name
    await apb.write(ADDR["ERR"], 1)
    await apb.write(count_addr("MET_SAT"), 1)
    await apb.write(ADDR["CTRL"], 0)
    await apb.write(ADDR["SEED_THR"], 9)
    assert await apb.read(ADDR["SEED_THR"]) == 9
    await h.cycles(4)
    h.finish()


@cocotb.test()
async def test_apb_timing(dut):
    """One wait state, prdata only on the completing read cycle."""
    h = await start(dut, 13)
    t = h.cycle + 6
    h.script_apb(t, False, ADDR["ID"])
    h.script_apb(t + 3, True, ADDR["SEED_THR"], 0x33)
    h.script_apb(t + 6, False, ADDR["SEED_THR"])
    # a setup phase held for three cycles
    h.script_apb(t + 12, False, ADDR["VERSION"])
    for c in (t + 8, t + 9):
        h.plan[c] = dict(psel=1, penable=0, pwrite=0, paddr=ADDR["VERSION"], pwdata=0, pstrb=0)
    await h.until(t + 14)
    assert [c for c, *_ in h.done] == [t, t + 3, t + 6, t + 12]
    assert h.result(t) == (0, REG["ID"][2])
    assert h.result(t + 3) == (0, 0)
    assert h.result(t + 6) == (0, 0x33)
    assert h.result(t + 12) == (0, REG["VERSION"][2])
    h.finish()


# =============================================================================
# Tests: status counters
# =============================================================================
@cocotb.test()
async def test_counter_same_cycle(dut):
    """Read, clear, ERR clear and CTRL.CLEAR meeting increments."""
    h = await start(dut, 14)
    c = h.cycle + 10
    for k in range(5):
        h.plan[c + k] = dict(ing_proto_err=0b001)
    h.plan[c + 1] = dict(ing_proto_err=0b011)
    await h.until(c + 8)
    assert await read_count(h, "PROTO_PF0") == 5
    assert await read_count(h, "PROTO_PF1") == 1

    t = h.cycle + 10
    # clear meeting an increment leaves the increment
    h.script_apb(t, True, count_addr("PROTO_PF0"), 1)
    h.plan.setdefault(t, {}).update(ing_proto_err=0b001)
    # a read whose first access cycle meets an increment returns the old value
    h.script_apb(t + 4, False, count_addr("PROTO_PF1"))
    h.plan.setdefault(t + 3, {}).update(ing_proto_err=0b010)
    # the increment one cycle earlier is seen
    h.script_apb(t + 8, False, count_addr("PROTO_PF1"))
    h.plan.setdefault(t + 6, {}).update(ing_proto_err=0b010)
    h.script_apb(t + 12, False, count_addr("PROTO_PF0"))
    # ERR set meeting its clear stays set
    h.script_apb(t + 16, True, ADDR["ERR"], bit("PROTO_PF2") | bit("PROTO_PF1"))
    h.plan.setdefault(t + 16, {}).update(ing_proto_err=0b100)
    h.script_apb(t + 20, False, ADDR["ERR"])
    # CTRL.CLEAR meeting an increment
    h.script_apb(t + 24, True, ADDR["CTRL"], CTRL_CLEAR)
    h.plan.setdefault(t + 24, {}).update(ing_proto_err=0b100)
    await h.until(t + 28)
    assert h.result(t) == (0, 0)
    assert h.result(t + 4) == (0, 1)
    assert h.result(t + 8) == (0, 3)
    assert h.result(t + 12) == (0, 1)
    assert h.result(t + 20) == (0, bit("PROTO_PF0") | bit("PROTO_PF2"))
    assert await read_count(h, "PROTO_PF0") == 0
    assert await read_count(h, "PROTO_PF1") == 0
    assert await read_count(h, "PROTO_PF2") == 1
    assert await h.apb.read(ADDR["ERR"]) == bit("PROTO_PF2")
    # a write with bit 0 clear, or byte 0 not selected, does not clear
    await h.apb.write(count_addr("PROTO_PF2"), 0xFFFFFFFE)
    await h.apb.write(count_addr("PROTO_PF2"), 1, strb=0xE)
    assert await read_count(h, "PROTO_PF2") == 1
    # ERR bit 8 is in byte 1
    h.plan[h.cycle + 2] = dict(os_stat_met_sat=1)
    await h.cycles(4)
    assert await h.apb.read(ADDR["ERR"]) == bit("PROTO_PF2")
    h.finish()


@cocotb.test()
async def test_output_flags_counted(dut):
    """JET_TRUNC, JET_SAT and MET_SAT count only on cycle L_J of an event."""
    h = await start(dut, 15)
    f = Frames(h.cycle + 4, 594, 0)
    h.frames = f
    await h.cycles(2)
    a = f.start
    out = a + T_TAKE - T_HDR
    h.plan[out - 1] = dict(os_stat_jet_trunc=1, os_stat_jet_sat=1, os_stat_met_sat=1)
    h.plan[out] = dict(os_stat_jet_trunc=1, os_stat_jet_sat=0, os_stat_met_sat=1)
    h.plan[out + 1] = dict(os_stat_jet_trunc=1, os_stat_jet_sat=1, os_stat_met_sat=1)
    h.plan[out + FRAME] = dict(os_stat_jet_trunc=0, os_stat_jet_sat=1, os_stat_met_sat=1)
    await h.until(out + FRAME + 4)
    assert h.strobes["take"][:2] == [out, out + FRAME]
    assert await read_count(h, "JET_TRUNC") == 1
    assert await read_count(h, "JET_SAT") == 1
    assert await read_count(h, "MET_SAT") == 2
    assert await h.apb.read(ADDR["ERR"]) == bit("JET_TRUNC") | bit("JET_SAT") | bit("MET_SAT")
    await h.apb.write(ADDR["ERR"], bit("MET_SAT"), strb=0x1)
    assert await h.apb.read(ADDR["ERR"]) == bit("JET_TRUNC") | bit("JET_SAT") | bit("MET_SAT")
    await h.apb.write(ADDR["ERR"], bit("MET_SAT"), strb=0x2)
    assert await h.apb.read(ADDR["ERR"]) == bit("JET_TRUNC") | bit("JET_SAT")
    h.finish()


# =============================================================================
# Tests: resets
# =============================================================================
@cocotb.test()
async def test_aresetn_alone(dut):
    """aresetn mid-event keeps registers, banks and status, then re-aligns."""
    h = await start(dut, 17)
    await commit_config(h, ORBIT_LEN=5, CONE_R=50)
    h.frames = Frames(h.cycle + 3, 5, 10)
    h.proto_rate = 0.05
    await h.cycles(4 * FRAME + 17)
    await h.apb.write(ADDR["SEED_THR"], 33)
    banks = (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value), int(dut.epoch.value))
    counts = list(h.model.counts)
    sticky = h.model.sticky
    h.proto_rate = 0.0
    low = h.cycle + 1
    h.aresetn = 0
    # an access completing while aresetn is low
    h.script_apb(low + 2, False, ADDR["SEED_THR"])
    await h.until(low + 3)
    h.aresetn = 1
    # a header on the first cycle after the reset aligns at once
    first = h.cycle + 1
    h.frames = Frames(first, 5, 6, upper=0xABC)
    await h.until(first)
    assert h.result(low + 2) == (0, 33)
    assert h.dp_low[-1] == first - 1
    assert not [c for c in h.strobes["met_start"] + h.strobes["cone_load"] + h.strobes["os_rank"]
                if low < c < first + 2], "strobe after the reset"
    await h.until(first + 2)
    assert h.hdrs[-1][0] == first and h.hdrs[-1][1].number == 0 and h.hdrs[-1][1].bx == 6
    assert (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value), int(dut.epoch.value)) == banks
    assert h.model.counts == counts and h.model.sticky == sticky
    assert await h.apb.read(ADDR["SEED_THR"]) == 33
    assert await h.apb.read(ADDR["EVENT"]) == 0
    await h.cycles(5 * FRAME)
    assert await h.apb.read(ADDR["ORBIT"]) == 1
    h.finish(min_events=6)


@cocotb.test()
async def test_aresetn_on_header_cycle(dut):
    """aresetn low on a header cycle: no event, EVENT cleared after it."""
    h = await start(dut, 18)
    f = Frames(h.cycle + 3, 594, 0)
    h.frames = f
    await h.cycles(3 * FRAME)
    nxt = h.model.newest.h + FRAME
    number = h.model.newest.number
    h.plan[nxt] = dict(aresetn=0)
    h.script_apb(nxt + 1, False, ADDR["EVENT"])
    h.script_apb(nxt + 4, False, ADDR["EVENT"])
    await h.until(nxt + 5)
    assert h.event_at(nxt) is None
    assert h.result(nxt + 1) == (0, number)
    assert h.result(nxt + 4) == (0, 0)
    assert await h.apb.read(ADDR["STATE"]) & 2 == 0
    h.finish()


@cocotb.test()
async def test_presetn_alone(dut):
    """presetn mid-traffic resets staging and status, the datapath runs on."""
    h = await start(dut, 19)
    await h.apb.write(ADDR["SEED_THR"], 0x55)
    await commit_config(h, ORBIT_LEN=4)
    h.frames = Frames(h.cycle + 4, 4, 0)
    h.proto_rate = 0.05
    await h.cycles(3 * FRAME)
    await h.apb.write(ADDR["JET_THR"], 99)
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
    banks = (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value))
    epoch = h.model.epoch
    before = len(h.hdrs)
    h.presetn = 0
    await h.cycles(2)
    assert int(dut.pready.value) == 0
    await h.cycles(3)
    h.presetn = 1
    # setup on the first cycle after presetn, completing two cycles later
    first = h.cycle + 1
    h.script_apb(first + 2, False, ADDR["JET_THR"])
    await h.until(first + 3)
    assert h.result(first + 2) == (0, REG["JET_THR"][2])
    assert await h.apb.read(ADDR["SEED_THR"]) == REG["SEED_THR"][2]
    assert await h.apb.read(ADDR["CTRL"]) == 0
    assert (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value)) == banks
    assert h.model.epoch == epoch

    # presetn on the completing cycle holds pready low, the access completes
    # after the reset
    t = h.cycle + 6
    h.script_hold(t - 2, t + 4, False, ADDR["LATENCY"])
    for c in range(t, t + 3):
        h.plan.setdefault(c, {}).update(presetn=0)
    await h.until(t + 6)
    assert h.result(t) is None and h.result(t + 4) == (0, LATENCY)
    await h.cycles(5 * FRAME)
    assert len(h.hdrs) >= before + 5
    assert h.model.epoch == epoch, "snapshot without COMMIT"
    h.finish(min_events=6)


@cocotb.test()
async def test_snapshot_on_presetn(dut):
    """A snapshot due on the first cycle of presetn is still taken."""
    h = await start(dut, 20)
    await commit_config(h, ORBIT_LEN=4)
    h.frames = Frames(h.cycle + 4, 4, 0)
    await h.cycles(2 * FRAME)
    await commit_config(h, ETA_MAX=300)
    epoch = h.model.epoch
    snap = next_orbit_start(h, h.cycle + 10)
    h.plan[snap] = dict(presetn=0)
    h.plan[snap + 1] = dict(presetn=0)
    await h.until(snap + 3)
    assert h.event_at(snap).snapshot and h.model.epoch != epoch
    assert h.model.banks[h.model.epoch]["ETA_MAX"] == 300
    assert await h.apb.read(ADDR["CTRL"]) == 0
    assert await h.apb.read(ADDR["ETA_MAX"]) == REG["ETA_MAX"][2]
    h.finish()


@cocotb.test()
async def test_both_resets(dut):
    """Both resets together restore the default banks and epoch 0."""
    h = await start(dut, 21)
    await commit_config(h, ORBIT_LEN=4, SEED_THR=77)
    h.frames = Frames(h.cycle + 4, 4, 0)
    await h.cycles(2 * FRAME)
    assert h.model.epoch == 1
    h.aresetn = 0
    h.presetn = 0
    await h.cycles(2)
    h.aresetn = 1
    h.presetn = 1
    await h.cycles(2)
    d = pack_config(default_config())
    assert (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value), int(dut.epoch.value)) == (d, d, 0)
    assert await h.apb.read(ADDR["STATE"]) & 1 == 0
    await h.cycles(2 * FRAME)
    h.finish()


@cocotb.test()
async def test_resync(dut):
    """CTRL.RESYNC holds the datapath in reset one cycle, then re-aligns."""
    h = await start(dut, 22)
    await commit_config(h, ORBIT_LEN=4)
    f = Frames(h.cycle + 9, 4, 200)
    h.frames = f
    await h.cycles(3 * FRAME + 30)
    t = h.cycle + 4
    h.script_apb(t, True, ADDR["CTRL"], CTRL_RESYNC | CTRL_COMMIT)
    await h.until(t + 3)
    assert [c for c in h.dp_low if c > t - 10] == [t + 1]
    assert not h.model.aligned
    assert await h.apb.read(ADDR["CTRL"]) == CTRL_COMMIT
    before = len(h.hdrs)
    await h.cycles(6 * FRAME)
    after = [c for c, _ in h.hdrs[before:]]
    assert after and after == [after[0] + FRAME * k for k in range(len(after))]
    assert h.hdrs[before][1].snapshot, "the aligning event takes the pending snapshot"
    assert not [c for c in h.strobes["met_start"] if t + 1 < c < after[0] + 2]
    h.finish(min_events=6)


@cocotb.test()
async def test_random_traffic(dut):
    """Random registers, commits, resets, faults and status against the model."""
    h = await start(dut, 23)
    rng = random.Random(23)
    await commit_config(h, ORBIT_LEN=4)
    f = Frames(h.cycle + 4, 4, rng.randrange(4096), upper=rng.getrandbits(40))
    for n in range(200):
        if rng.random() < 0.3:
            s = rng.randrange(3)
            kind = rng.choice(["missing", "bx", "orbit", "flip", "flags"])
            value = {"missing": {s}, "bx": {s: 6}, "orbit": {s}, "flip": {s: rng.randrange(64)},
                     "flags": {s: rng.randrange(8)}}[kind]
            f.faults[n] = {kind: value}
    h.frames = f
    h.proto_rate = 0.05
    h.stat_rate = 0.2
    apb = h.apb_free
    await h.cycles(2)
    addrs = [REG[n][0] for n in REG] + [count_addr(n) for n in COUNTERS] + [0x00C, 0x800]
    for step in range(300):
        what = rng.random()
        addr = rng.choice(addrs)
        if what < 0.45:
            await apb.read(addr)
        elif what < 0.9:
            value = rng.getrandbits(32)
            if addr == ADDR["CTRL"]:
                value &= CTRL_COMMIT | CTRL_CLEAR if rng.random() < 0.9 else 7
            if addr == ADDR["ORBIT_LEN"]:
                value = rng.randrange(2, 7)
            if addr == ADDR["CONE_R"]:
                value = rng.randrange(120, 136)
            await apb.write(addr, value, strb=rng.randrange(16))
        elif what < 0.95:
            await h.cycles(rng.randrange(1, 80))
        else:
            which = rng.randrange(3)
            if which != 1:
                h.aresetn = 0
            if which != 0:
                h.presetn = 0
            await h.cycles(rng.randrange(1, 4))
            h.aresetn = 1
            h.presetn = 1
    await h.cycles(4 * FRAME)
    h.finish(min_events=10)


if __name__ == "__main__":
    sources = tqrun.read_filelist(tqrun.RTL / "tq_jm_ctrl.f")
    sources.append(str(tqrun.ROOT / "dv" / "sva" / "tq_jm_ctrl_chk.sv"))
    tqrun.run_bench("jm_ctrl", "tq_jm_ctrl", sources, "tb_jm_ctrl", HERE)
