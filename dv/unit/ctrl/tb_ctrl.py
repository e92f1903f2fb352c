# =============================================================================
# tb_ctrl.py : tq_ctrl schedule, configuration and register testbench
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
from ctrl_model import (  # noqa: E402
    ARRAY, BX_W, CDF_N, CONE_MAX, COUNTERS, FRAME, NPORT, REG, RES_N, STAGING, STROBES, CtrlModel,
    default_config, pack_config, tqrun)

DROP_MAX = 1023


# =============================================================================
# Stimulus
# =============================================================================
class HeaderSource:
    """Header beats of an upstream link set, as tq_ingress shows them (cycle 1)."""

    def __init__(self, start, orbit_len, bx, pos, ports=0xFF):
        self.start = start
        self.orbit_len = orbit_len
        self.bx = bx
        self.pos = pos
        self.ports = ports

    def at(self, cycle):
        if cycle < self.start or (cycle - self.start) % FRAME:
            return None
        n = (cycle - self.start) // FRAME
        pos = (self.pos + n) % self.orbit_len
        bx = (self.bx + 6 * pos) % (1 << BX_W)
        return bx, int(pos == 0)


class Harness:
    """Drives every non-APB input each cycle, runs the model and compares."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CtrlModel()
        self.cycle = 0
        self.aresetn = 0
        self.presetn = 0
        self.source = None
        self.feedback = True
        self.skip = 0.0
        self.noise = 0.0
        self.plan = {}
        self.errors = []
        self.compared = 0
        self.seen = {name: 0 for name, *_ in STROBES}
        self.hdrs = []
        self.words = []
        self.done = []
        self.banks = []
        self.tick = Trigger()
        bus = ApbBus.from_prefix(dut, None, optional_signals=["penable", "pstrb", "pprot", "pslverr"])
        self.apb = ApbMaster(bus, dut.clk, timeout_max=64)
        self.apb.return_int = True
        # responses seen by this one are checked by the model only
        bus = ApbBus.from_prefix(dut, None, optional_signals=["penable", "pstrb", "pprot"])
        self.apb_free = ApbMaster(bus, dut.clk, timeout_max=64)
        self.apb_free.return_int = True
        self.pending_status = {}

    # -------------------------------------------------------------------------
    # Per-cycle inputs
    # -------------------------------------------------------------------------
    def drive(self):
        dut = self.dut
        c = self.cycle
        plan = self.plan.pop(c, {})
        dut.aresetn.value = plan.get("aresetn", self.aresetn)
        dut.presetn.value = plan.get("presetn", self.presetn)

        valid = orbit = bx_flat = 0
        if self.source:
            beat = self.source.at(c)
            if beat:
                bx, flag = beat
                valid = self.source.ports
                orbit = self.source.ports if flag else 0
                for p in range(NPORT):
                    bx_flat |= bx << (p * BX_W)
        dut.hdr_valid.value = plan.get("hdr_valid", valid)
        dut.hdr_orbit.value = plan.get("hdr_orbit", orbit)
        dut.hdr_bx.value = plan.get("hdr_bx", bx_flat)

        # unit status of the events in flight
        ing = self.pending_status.pop(("ing", c), None)
        frz = self.pending_status.pop(("frz", c), None)
        trunc = self.pending_status.pop(("trunc", c), None)
        dut.ing_evt_valid.value = int(ing is not None)
        dut.ing_evt_tag.value = ing[0] if ing else self.rng.randrange(512)
        dut.ing_evt_link_err.value = ing[1] if ing else self.rng.randrange(2)
        drops = ing[2] if ing else [self.rng.randrange(DROP_MAX + 1) for _ in range(4)]
        dut.ing_evt_drop_trk.value = drops[0]
        dut.ing_evt_drop_had.value = drops[1]
        dut.ing_evt_drop_em.value = drops[2]
        dut.ing_evt_drop_mu.value = drops[3]
        dut.vtx_frz_valid.value = int(frz is not None)
        dut.vtx_frz_tag.value = frz[0] if frz else self.rng.randrange(512)
        dut.vtx_frz_z0.value = frz[1] if frz else self.rng.randrange(1024)
        dut.vtx_frz_missing.value = frz[2] if frz else self.rng.randrange(2)
        dut.out_stat_valid.value = int(trunc is not None)
        dut.out_stat_trunc.value = trunc if trunc is not None else self.rng.randrange(64)

        def pulse(p):
            return int(self.rng.random() < p)

        n = self.noise
        dut.ing_stat_align_err.value = sum(pulse(n) << p for p in range(NPORT))
        dut.ing_stat_proto_err.value = sum(pulse(n) << p for p in range(NPORT))
        dut.ing_stat_oos.value = self.rng.randrange(9) if pulse(n) else 0
        dut.vtx_stat_late.value = pulse(n)
        dut.vtx_stat_unmatched.value = pulse(n)
        dut.vtx_stat_dup.value = pulse(n)
        for name, value in plan.items():
            if name not in ("aresetn", "presetn", "hdr_valid", "hdr_orbit", "hdr_bx"):
                getattr(dut, name).value = value

    def schedule_status(self, ev):
        """Plays tq_ingress, tq_vtxassoc and tq_outsort for one event."""
        if not self.feedback:
            return
        rng = self.rng
        if rng.random() < self.skip:
            return
        drops = [0, 0, 0, 0]
        if rng.random() < 0.3:
            drops[rng.randrange(4)] = rng.randrange(1, 40)
        self.pending_status[("ing", ev.start + 50)] = (ev.tag, int(rng.random() < 0.3), drops)
        self.pending_status[("frz", ev.start + 74)] = (ev.tag, rng.randrange(1024),
                                                       int(rng.random() < 0.3))
        for r in range(6):
            if rng.random() < 0.3:
                self.pending_status[("trunc", ev.start + 116 + 8 * r + 15)] = rng.randrange(1, 32)

    # -------------------------------------------------------------------------
    # Sample and compare
    # -------------------------------------------------------------------------
    def sample_inputs(self):
        dut = self.dut
        names = ["aresetn", "presetn", "psel", "penable", "pwrite", "paddr", "pwdata", "pstrb",
                 "hdr_valid", "hdr_orbit", "hdr_bx", "ing_evt_valid", "ing_evt_tag",
                 "ing_evt_link_err", "ing_stat_align_err", "ing_stat_proto_err", "ing_stat_oos",
                 "vtx_frz_valid", "vtx_frz_tag", "vtx_frz_z0", "vtx_frz_missing", "vtx_stat_late",
                 "vtx_stat_unmatched", "vtx_stat_dup", "out_stat_valid", "out_stat_trunc"]
        i = {n: int(getattr(dut, n).value) for n in names}
        i["drop"] = [int(dut.ing_evt_drop_trk.value), int(dut.ing_evt_drop_had.value),
                     int(dut.ing_evt_drop_em.value), int(dut.ing_evt_drop_mu.value)]
        return i

    def check(self, name, got, want):
        if got != want:
            self.errors.append(f"cycle {self.cycle}: {name} = {got:#x}, expected {want:#x}")

    def compare(self, exp):
        dut = self.dut
        got = lambda n: int(getattr(dut, n).value)  # noqa: E731
        self.compared += 1
        for n in ("dp_rst_n", "ing_run", "ing_hdr", "vtx_open", "out_hdr_valid", "pready",
                  "pslverr", "prdata"):
            want = exp["ing_hdr"] if n == "vtx_open" else exp[n]
            self.check(n, got(n), want)
        if exp["ing_hdr"]:
            for n, m in (("ing_tag", "ing_tag"), ("ing_bx_exp", "ing_bx_exp"),
                         ("ing_orbit_exp", "ing_orbit_exp"), ("vtx_open_tag", "ing_tag"),
                         ("vtx_open_bx", "ing_bx_exp")):
                self.check(n, got(n), exp[m])
            self.hdrs.append((self.cycle, exp["ing_tag"], exp["ing_bx_exp"], exp["ing_orbit_exp"]))
        for name, _, _, region_sig, tag_sig in STROBES:
            self.check(name, got(name), exp[name])
            if exp[name]:
                self.seen[name] += 1
                self.check(tag_sig, got(tag_sig), exp[tag_sig])
                if region_sig:
                    self.check(region_sig, got(region_sig), exp[region_sig])
        if exp["out_hdr_valid"]:
            self.check("out_hdr_word", got("out_hdr_word"), exp["out_hdr_word"])
            self.words.append((self.cycle, exp["out_hdr_word"]))
        for n in ("cfg_bank0", "cfg_bank1"):
            self.check(n, got(n), exp[n])
        self.banks.append((exp["cfg_bank0"], exp["cfg_bank1"]))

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
            if exp["new_event"] is not None and inputs["aresetn"]:
                self.schedule_status(exp["new_event"])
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
        """APB access planned to complete on cycle complete (presetn high)."""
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
        for c, write, addr, err, data in self.done:
            if c == cycle:
                return err, data
        return None

    def finish(self, min_events=0):
        for e in self.errors[:20]:
            self.dut._log.error(e)
        assert not self.errors, f"{len(self.errors)} mismatches"
        assert self.compared > 0, "nothing compared"
        if min_events:
            assert len(self.hdrs) >= min_events, f"only {len(self.hdrs)} events"
            for name, count in self.seen.items():
                assert count > 0, f"no {name} strobe seen"


async def start(dut, seed=1):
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
    """First event start at or after cycle after that begins an orbit."""
    m = h.model
    last = m.events[-1]
    pos, start = last.pos, last.start
    olen = m.banks[m.epoch]["ORBIT_LEN"]
    while True:
        pos = 0 if pos + 1 >= olen else pos + 1
        start += FRAME
        if pos == 0 and start >= after:
            return start


async def commit_orbit_len(h, length):
    await h.apb.write(REG["ORBIT_LEN"], length)
    await h.apb.write(REG["CTRL"], 1)


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_schedule(dut):
    """Alignment on the first orbit header and every strobe at its cycle."""
    h = await start(dut, 1)
    src_start = h.cycle + 20
    h.source = HeaderSource(src_start, 594, 100, 592)
    await h.until(src_start + FRAME + 5)
    assert not h.hdrs, "aligned without an orbit header"
    await h.until(src_start + 2 * FRAME)
    assert h.hdrs and h.hdrs[0][0] == src_start + 2 * FRAME, "alignment cycle"
    assert h.hdrs[0][2] == 100 + 6 * 0 and h.hdrs[0][3] == 1
    await h.cycles(9 * FRAME)
    starts = [c for c, *_ in h.hdrs]
    assert starts == [starts[0] + FRAME * k for k in range(len(starts))]
    h.finish(min_events=8)


@cocotb.test()
async def test_short_orbit_bx(dut):
    """BX and orbit sequence of the headers with a 4-event orbit."""
    h = await start(dut, 2)
    await commit_orbit_len(h, 4)
    h.source = HeaderSource(h.cycle + 10, 4, 4090, 0)
    await h.cycles(14 * FRAME)
    events = h.hdrs
    assert len(events) >= 12
    for n, (_, tag, bx, orbit) in enumerate(events):
        assert bx == (4090 + 6 * (n % 4)) % 4096, f"event {n} bx {bx}"
        assert orbit == int(n % 4 == 0), f"event {n} orbit {orbit}"
        assert tag & 0xFF == n & 0xFF
        assert tag >> 8 == 1, "aligning snapshot flips the epoch"
    words = h.words
    assert len(words) >= 9
    for n, (_, word) in enumerate(words):
        assert word >> 32 == n and word & 0xFFF == (4090 + 6 * (n % 4)) % 4096
    h.finish(min_events=12)


@cocotb.test()
async def test_header_word(dut):
    """Output header word fields from the event status."""
    h = await start(dut, 3)
    h.source = HeaderSource(h.cycle + 5, 594, 7, 0)
    await h.cycles(12 * FRAME)
    # events without unit status start with clear flags
    h.skip = 0.5
    await h.cycles(12 * FRAME)
    assert len(h.words) >= 8
    flags = set()
    for _, word in h.words:
        flags.add((word >> 13) & 7)
    assert len(flags) > 2, "header flags never varied"
    h.finish(min_events=10)


@cocotb.test()
async def test_ref_port(dut):
    """Alignment on port 5 with port 0 silent, then on port 2 after a resync."""
    h = await start(dut, 4)
    await h.apb.write(REG["REF_PORT"], 5)
    assert await h.apb.read(REG["REF_PORT"]) == 5
    h.source = HeaderSource(h.cycle + 7, 594, 300, 0, ports=0xFE)
    await h.cycles(4 * FRAME)
    assert h.hdrs, "no alignment on port 5"
    first = h.hdrs[0][0]
    await h.apb.write(REG["REF_PORT"], 2)
    await h.apb.write(REG["CTRL"], 2)
    await h.cycles(3)
    assert h.model.events == [] or h.model.events[0].start > first
    h.source = HeaderSource(h.cycle + 11, 3, 50, 1, ports=0x04)
    await h.cycles(6 * FRAME)
    assert h.hdrs[-1][0] > first + 4 * FRAME
    h.finish(min_events=4)


@cocotb.test()
async def test_aresetn_mid_event(dut):
    """aresetn alone in mid-event keeps registers and banks, then re-aligns."""
    h = await start(dut, 5)
    await commit_orbit_len(h, 5)
    h.source = HeaderSource(h.cycle + 3, 5, 10, 0)
    h.noise = 0.05
    await h.cycles(4 * FRAME + 17)
    await h.apb.write(REG["Z0_WIN"], 33)
    banks = h.banks[-1]
    counts_before = list(h.model.counts)
    h.aresetn = 0
    await h.cycles(4)
    h.aresetn = 1
    # a header on the first cycle after the reset aligns at once
    first = h.cycle + 1
    h.plan[first] = dict(hdr_valid=0xFF, hdr_orbit=0xFF, hdr_bx=0)
    h.source = HeaderSource(first + FRAME, 5, 6, 1)
    await h.cycles(2)
    assert h.hdrs[-1][0] == first and h.hdrs[-1][2] == 0
    assert h.banks[-1] == banks
    assert await h.apb.read(REG["Z0_WIN"]) == 33
    assert all(a >= b for a, b in zip(h.model.counts, counts_before))
    await h.cycles(5 * FRAME)
    h.finish(min_events=6)


@cocotb.test()
async def test_resync(dut):
    """A resync clears the schedule for one cycle and re-aligns."""
    h = await start(dut, 6)
    await commit_orbit_len(h, 4)
    h.source = HeaderSource(h.cycle + 9, 4, 200, 0)
    await h.cycles(5 * FRAME + 30)
    before = len(h.hdrs)
    await h.apb.write(REG["CTRL"], 2)
    await h.cycles(2)
    assert not h.model.aligned
    await h.cycles(6 * FRAME)
    assert len(h.hdrs) > before + 3
    starts = [c for c, *_ in h.hdrs[before:]]
    assert starts == [starts[0] + FRAME * k for k in range(len(starts))]
    h.finish(min_events=6)


@cocotb.test()
async def test_apb_registers(dut):
    """Identification, read-back of every staging register, strobes and errors."""
    h = await start(dut, 7)
    apb = h.apb
    assert await apb.read(REG["ID"]) == 0x54515046
    assert await apb.read(REG["LATENCY"]) == 133
    assert await apb.read(REG["VERSION"]) == 0x00000100
    rng = random.Random(7)
    for name in STAGING:
        if name in ("CONE_LINK", "CONE_PUPPI", "ORBIT_LEN"):
            continue
        value = rng.getrandbits(32)
        await apb.write(REG[name], value)
        width = {"PHI_CTR": 11, "Z0_WIN": 10, "Z0_DEF": 10, "EM_THR": 14, "ETA_FWD": 11,
                 "C_MED": 12, "C_IRMS": 8, "C_PTCUT": 14, "F_MED": 12, "F_IRMS": 8,
                 "F_PTCUT": 14}[name]
        assert await apb.read(REG[name]) == value & ((1 << width) - 1), name
    await apb.write(REG["CONE_LINK"], 20 | 13 << 8 | 13 << 16)
    assert await apb.read(REG["CONE_LINK"]) == 20 | 13 << 8 | 13 << 16
    await apb.write(REG["CONE_PUPPI"], 5 | 72 << 8)
    assert await apb.read(REG["CONE_PUPPI"]) == 5 | 72 << 8
    await apb.write(REG["ORBIT_LEN"], 4)
    assert await apb.read(REG["ORBIT_LEN"]) == 4
    res_base, _ = ARRAY["RES"]
    cdf_base, _ = ARRAY["CDF"]
    for i in range(RES_N):
        await apb.write(res_base + 4 * i, 0xABC0 + i)
    for i in range(CDF_N):
        await apb.write(cdf_base + 4 * i, 3 * i)
    for i in range(RES_N):
        assert await apb.read(res_base + 4 * i) == (0xABC0 + i) & 0xFFF
    for i in range(CDF_N):
        assert await apb.read(cdf_base + 4 * i) == 3 * i

    # byte strobes
    await apb.write(REG["ETA_FWD"], 0x0155)
    await apb.write(REG["ETA_FWD"], 0x0600, strb=0x2)
    assert await apb.read(REG["ETA_FWD"]) == 0x655
    await apb.write(REG["ETA_FWD"], 0x07AA, strb=0x1)
    assert await apb.read(REG["ETA_FWD"]) == 0x6AA

    # errors
    await apb.write(REG["ID"], 1, error_expected=True)
    await apb.write(REG["STATE"], 1, error_expected=True)
    await apb.write(REG["EVENT"], 1, error_expected=True)
    await apb.write(REG["VERSION"], 0x0000FFFF, error_expected=True)
    assert await apb.read(REG["VERSION"]) == 0x00000100
    await apb.read(0x024, error_expected=True)
    await apb.write(0x0FC, 5, error_expected=True)
    await apb.read(cdf_base + 4 * CDF_N, error_expected=True)
    await apb.read(0x200 + 4 * len(COUNTERS), error_expected=True)
    await apb.read(0xFFC, error_expected=True)
    await h.cycles(4)
    h.finish()


@cocotb.test()
async def test_refused_writes(dut):
    """Every cone limit, the orbit length and staging writes under COMMIT."""
    h = await start(dut, 8)
    apb = h.apb
    link = REG["CONE_LINK"]
    puppi = REG["CONE_PUPPI"]

    def cones(had, em, mu):
        return had | em << 8 | mu << 16

    cases = [
        (link, cones(36, 0, 0), cones(37, 0, 0)),       # 2 R_had
        (link, cones(0, 0, 36), cones(0, 0, 37)),       # R_had + 2 R_mu
        (link, cones(0, 24, 0), cones(0, 25, 0)),       # R_had + 3 R_em
        (link, cones(20, 13, 13), cones(20, 13, 14)),   # R_had + 2 R_em + 2 R_mu
        (puppi, 1 | CONE_MAX << 8, 1 | (CONE_MAX + 1) << 8),
        (puppi, 9 | 9 << 8, 10 | 9 << 8),
        (puppi, 1 | 9 << 8, 0 | 9 << 8),
        (REG["ORBIT_LEN"], 4, 3),
    ]
    for addr, good, bad in cases:
        await apb.write(addr, good)
        await apb.write(addr, bad, error_expected=True)
        assert await apb.read(addr) == good, f"{addr:#x} changed by a refused write"

    # the other cones take part in each limit
    await apb.write(link, cones(24, 12, 8))
    await apb.write(link, cones(24, 17, 8), error_expected=True)
    await apb.write(link, cones(0, 17, 0), strb=0x2, error_expected=True)

    # staging refused while COMMIT is pending, accepted after a cancel
    await apb.write(REG["Z0_DEF"], 5)
    await apb.write(REG["CTRL"], 1)
    assert await apb.read(REG["CTRL"]) == 1
    await apb.write(REG["Z0_DEF"], 6, error_expected=True)
    await apb.write(res_addr(3), 1, error_expected=True)
    await apb.write(REG["REF_PORT"], 1)
    await apb.write(REG["CTRL"], 0)
    await apb.write(REG["Z0_DEF"], 6)
    assert await apb.read(REG["Z0_DEF"]) == 6
    await h.cycles(4)
    h.finish()


def res_addr(i):
    return ARRAY["RES"][0] + 4 * i


def cdf_addr(i):
    return ARRAY["CDF"][0] + 4 * i


@cocotb.test()
async def test_staging_locked_by_commit(dut):
    """Every staging register and table entry refuses a write while COMMIT is set."""
    h = await start(dut, 18)
    apb = h.apb
    addrs = [REG[name] for name in STAGING] + [res_addr(i) for i in range(RES_N)] \
        + [cdf_addr(i) for i in range(CDF_N)]
    # no link headers, so no snapshot clears COMMIT during the test
    await apb.write(REG["CTRL"], 1)
    before = {}
    for addr in addrs:
        before[addr] = await apb.read(addr)
        await apb.write(addr, before[addr] ^ 1, error_expected=True)
        assert await apb.read(addr) == before[addr], f"{addr:#x} written under COMMIT"
    assert await apb.read(REG["CTRL"]) == 1

    # the same values are legal once COMMIT is cleared
    await apb.write(REG["CTRL"], 0)
    for addr in addrs:
        await apb.write(addr, before[addr] ^ 1)
        assert await apb.read(addr) == before[addr] ^ 1, f"{addr:#x} refused without COMMIT"
    await h.cycles(4)
    h.finish()


@cocotb.test()
async def test_snapshot_epoch(dut):
    """Commit mid-orbit lands on the next orbit start and flips the epoch."""
    h = await start(dut, 9)
    await commit_orbit_len(h, 4)
    h.source = HeaderSource(h.cycle + 4, 4, 0, 0)
    await h.cycles(FRAME + 30)
    assert h.model.epoch == 1
    bank1 = h.banks[-1][1]
    await h.apb.write(REG["PHI_CTR"], 0x123)
    await h.apb.write(res_addr(5), 0x777)
    await h.apb.write(cdf_addr(16), 0x40)
    await h.apb.write(REG["CTRL"], 1)
    snap = next_orbit_start(h, h.cycle + 1)
    await h.until(snap - 1)
    assert h.banks[-1][1] == bank1
    await h.until(snap + 1)
    epochs = [(c, tag >> 8) for c, tag, *_ in h.hdrs]
    assert epochs[-1] == (snap, 0), "snapshot event carries the new epoch"
    assert all(e == 1 for c, e in epochs[:-1])
    cfg = h.model.banks[0]
    assert cfg["PHI_CTR"] == 0x123 and cfg["RES"][5] == 0x777 and cfg["CDF"][16] == 0x40
    assert h.banks[-1][1] == bank1, "bank in use written"
    assert await h.apb.read(REG["CTRL"]) == 0
    assert await h.apb.read(REG["STATE"]) & 1 == 0
    await h.cycles(5 * FRAME)
    h.finish(min_events=6)


@cocotb.test()
async def test_state_on_snapshot_cycle(dut):
    """STATE and EVENT read with the snapshot cycle as first access cycle."""
    h = await start(dut, 19)
    await commit_orbit_len(h, 4)
    h.source = HeaderSource(h.cycle + 4, 4, 0, 0)
    await h.cycles(2 * FRAME)
    old = h.model.epoch
    await h.apb.write(REG["CTRL"], 1)
    snap = next_orbit_start(h, h.cycle + 20)
    last_cycle, last_tag, *_ = h.hdrs[-1]
    number = (last_tag & 0xFF) + (snap - last_cycle) // FRAME

    # first access cycles 4 before the snapshot and on it
    h.script_apb(snap - 3, False, REG["STATE"])
    h.script_apb(snap + 1, False, REG["STATE"])
    await h.until(snap + 3)
    assert h.result(snap - 3) == (0, old | 2)
    assert h.result(snap + 1) == (0, (1 - old) | 2), "STATE behind the snapshot event"

    # EVENT and STATE on the first cycle of the next event, without a snapshot
    following = snap + FRAME
    h.script_apb(following + 1, False, REG["EVENT"])
    h.script_apb(following + 5, False, REG["STATE"])
    await h.until(following + 7)
    assert h.result(following + 1) == (0, number + 1)
    assert h.result(following + 5) == (0, (1 - old) | 2)
    await h.cycles(FRAME)
    h.finish(min_events=4)


@cocotb.test()
async def test_rewrite_without_commit(dut):
    """A table rewritten across orbit starts changes nothing until committed."""
    h = await start(dut, 10)
    await commit_orbit_len(h, 4)
    h.source = HeaderSource(h.cycle + 4, 4, 0, 0)
    await h.cycles(FRAME)
    banks = h.banks[-1]
    for i in range(RES_N):
        await h.apb.write(res_addr(i), 100 + i)
        await h.cycles(40)
    assert h.banks[-1] == banks, "banks changed without COMMIT"
    await h.apb.write(REG["CTRL"], 1)
    snap = next_orbit_start(h, h.cycle + 1)
    await h.until(snap + 2)
    assert h.model.banks[h.model.epoch]["RES"] == [100 + i for i in range(RES_N)]
    await h.cycles(2 * FRAME)
    h.finish(min_events=6)


@cocotb.test()
async def test_write_on_snapshot_cycle(dut):
    """COMMIT set, staging write and COMMIT clear completing on the snapshot cycle."""
    h = await start(dut, 11)
    await commit_orbit_len(h, 4)
    h.source = HeaderSource(h.cycle + 4, 4, 0, 0)
    await h.cycles(2 * FRAME)

    # COMMIT set on the snapshot cycle waits for the next orbit start
    await h.apb.write(REG["Z0_WIN"], 44)
    epoch = h.model.epoch
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, True, REG["CTRL"], 1)
    await h.until(snap + 2)
    assert h.result(snap) == (0, 0)
    assert h.model.epoch == epoch and h.model.commit == 1
    snap2 = next_orbit_start(h, snap + 1)
    await h.until(snap2 + 1)
    assert h.model.epoch != epoch and h.model.commit == 0
    assert h.model.banks[h.model.epoch]["Z0_WIN"] == 44

    # staging write on the snapshot cycle is refused, the snapshot is taken
    await h.apb.write(REG["Z0_WIN"], 55)
    await h.apb.write(REG["CTRL"], 1)
    epoch = h.model.epoch
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, True, REG["Z0_WIN"], 66)
    await h.until(snap + 2)
    assert h.result(snap)[0] == 1
    assert h.model.epoch != epoch and h.model.banks[h.model.epoch]["Z0_WIN"] == 55
    assert await h.apb.read(REG["Z0_WIN"]) == 55

    # COMMIT cleared on the snapshot cycle: the snapshot still uses it
    await h.apb.write(REG["Z0_WIN"], 77)
    await h.apb.write(REG["CTRL"], 1)
    epoch = h.model.epoch
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, True, REG["CTRL"], 0)
    await h.until(snap + 2)
    assert h.model.epoch != epoch and h.model.commit == 0
    assert h.model.banks[h.model.epoch]["Z0_WIN"] == 77

    # staging write the cycle after the snapshot goes through
    await h.apb.write(REG["CTRL"], 1)
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap + 1, True, REG["Z0_WIN"], 88)
    await h.until(snap + 3)
    assert h.result(snap + 1) == (0, 0)
    assert await h.apb.read(REG["Z0_WIN"]) == 88
    await h.cycles(FRAME)
    h.finish(min_events=8)


@cocotb.test()
async def test_counter_clear_meets_increment(dut):
    """Clear, increment and read on one cycle; sticky set meeting its clear."""
    h = await start(dut, 12)
    h.feedback = False
    count = ARRAY["COUNT"][0]
    late = COUNTERS.index("VTX_LATE")
    drop = COUNTERS.index("DROP_HAD")
    align3 = COUNTERS.index("ALIGN_HAD0")
    c = h.cycle + 10
    for k in range(5):
        h.plan[c + k] = dict(vtx_stat_late=1)
    h.plan[c + 1] = dict(vtx_stat_late=1, ing_evt_valid=1, ing_evt_drop_trk=0, ing_evt_drop_had=9,
                         ing_evt_drop_em=0, ing_evt_drop_mu=0)
    await h.until(c + 8)
    assert await h.apb.read(count + 4 * late) == 5
    assert await h.apb.read(count + 4 * drop) == 9

    # clear meeting an increment keeps the increment
    t = h.cycle + 10
    h.script_apb(t, True, count + 4 * late, 1)
    h.plan.setdefault(t, {}).update(vtx_stat_late=1)
    # a read whose first access cycle meets an increment returns the old value
    h.script_apb(t + 4, False, count + 4 * drop)
    h.plan.setdefault(t + 3, {}).update(ing_evt_valid=1, ing_evt_drop_trk=0, ing_evt_drop_had=4,
                                        ing_evt_drop_em=0, ing_evt_drop_mu=0)
    h.script_apb(t + 8, False, count + 4 * late)
    # sticky set meeting its clear stays set
    h.script_apb(t + 12, True, REG["ERR"], 1 << align3)
    h.plan.setdefault(t + 12, {}).update(ing_stat_align_err=1 << 3)
    h.script_apb(t + 16, False, REG["ERR"])
    # command clear meeting an increment
    h.script_apb(t + 20, True, REG["CTRL"], 4)
    h.plan.setdefault(t + 20, {}).update(vtx_stat_dup=1)
    await h.until(t + 24)
    assert h.result(t) == (0, 0)
    assert h.result(t + 4) == (0, 9)
    assert h.result(t + 8) == (0, 1)
    assert h.result(t + 16) == (0, (1 << align3) | (1 << late) | (1 << drop))
    assert await h.apb.read(count + 4 * late) == 0
    assert await h.apb.read(count + 4 * drop) == 0
    assert await h.apb.read(count + 4 * COUNTERS.index("VTX_DUP")) == 1
    assert await h.apb.read(REG["ERR"]) == 1 << COUNTERS.index("VTX_DUP")
    h.plan[h.cycle + 2] = dict(ing_stat_align_err=1 << 3)
    await h.cycles(4)
    assert await h.apb.read(REG["ERR"]) == (1 << align3) | (1 << COUNTERS.index("VTX_DUP"))
    await h.apb.write(REG["ERR"], 1 << align3)
    assert await h.apb.read(REG["ERR"]) == 1 << COUNTERS.index("VTX_DUP")
    h.finish()


@cocotb.test()
async def test_counter_clear_values(dut):
    """Counter increments and clears by value, checked after each step."""
    h = await start(dut, 13)
    h.feedback = False
    count = ARRAY["COUNT"][0]
    late = COUNTERS.index("VTX_LATE")
    t = h.cycle + 6
    h.plan[t] = dict(vtx_stat_late=1)
    h.plan[t + 1] = dict(vtx_stat_late=1)
    await h.until(t + 3)
    assert await h.apb.read(count + 4 * late) == 2
    # the clear completes with an increment on the same cycle
    t = h.cycle + 6
    h.script_apb(t, True, count + 4 * late, 1)
    h.plan.setdefault(t, {}).update(vtx_stat_late=1)
    await h.until(t + 3)
    assert await h.apb.read(count + 4 * late) == 1
    # a write of 0 does not clear
    await h.apb.write(count + 4 * late, 0)
    assert await h.apb.read(count + 4 * late) == 1
    h.finish()


@cocotb.test()
async def test_presetn_alone(dut):
    """presetn in mid-traffic resets staging and status, banks and schedule run on."""
    h = await start(dut, 14)
    await h.apb.write(REG["PHI_CTR"], 0x55)
    await commit_orbit_len(h, 4)
    h.source = HeaderSource(h.cycle + 4, 4, 0, 0)
    h.noise = 0.05
    await h.cycles(3 * FRAME)
    await h.apb.write(REG["EM_THR"], 99)
    await h.apb.write(REG["CTRL"], 1)
    banks = h.banks[-1]
    epoch = h.model.epoch
    before = len(h.hdrs)
    h.presetn = 0
    await h.cycles(5)
    assert int(dut.pready.value) == 0
    h.presetn = 1
    # setup phase on the first cycle after presetn, completing two cycles later
    first = h.cycle + 1
    h.script_apb(first + 2, False, REG["EM_THR"])
    await h.until(first + 3)
    assert h.result(first + 2) == (0, 8)
    assert await h.apb.read(REG["PHI_CTR"]) == 0
    assert await h.apb.read(REG["CTRL"]) == 0
    assert await h.apb.read(REG["ERR"]) & ~(h.model.sticky) == 0
    assert h.banks[-1] == banks and h.model.epoch == epoch

    # presetn on the completing cycle holds pready low, the access completes
    # after the reset
    t = h.cycle + 6
    h.script_hold(t - 2, t + 4, False, REG["LATENCY"])
    for c in range(t, t + 3):
        h.plan.setdefault(c, {}).update(presetn=0)
    await h.until(t + 6)
    assert h.result(t) is None and h.result(t + 4) == (0, 133)

    # an access held in its access phase through presetn completes after it
    h.presetn = 0
    pending = cocotb.start_soon(h.apb.read(REG["ID"]))
    await h.cycles(6)
    h.presetn = 1
    assert await pending == 0x54515046
    await h.cycles(5 * FRAME)
    assert len(h.hdrs) >= before + 5
    assert h.model.epoch == epoch, "snapshot without COMMIT"
    h.finish(min_events=6)


@cocotb.test()
async def test_apb_after_aresetn(dut):
    """APB access on the first cycle after aresetn, and during it."""
    h = await start(dut, 15)
    h.source = HeaderSource(h.cycle + 4, 594, 0, 0)
    await h.cycles(2 * FRAME)
    h.aresetn = 0
    c = h.cycle + 1
    h.script_apb(c + 2, True, REG["C_PTCUT"], 21)
    await h.until(c + 4)
    h.aresetn = 1
    h.script_apb(h.cycle + 3, False, REG["C_PTCUT"])
    t = h.cycle + 3
    await h.until(t + 2)
    assert h.result(t) == (0, 21)
    await h.cycles(FRAME)
    h.finish()


@cocotb.test()
async def test_both_resets(dut):
    """Both resets together restore the default banks and epoch."""
    h = await start(dut, 16)
    await h.apb.write(REG["PHI_CTR"], 0x77)
    await commit_orbit_len(h, 4)
    h.source = HeaderSource(h.cycle + 4, 4, 0, 0)
    await h.cycles(2 * FRAME)
    assert h.model.epoch == 1
    h.aresetn = 0
    h.presetn = 0
    await h.cycles(2)
    h.aresetn = 1
    h.presetn = 1
    await h.cycles(3)
    d = pack_config(default_config())
    assert h.banks[-1] == (d, d)
    assert await h.apb.read(REG["STATE"]) == 0
    await h.cycles(2 * FRAME)
    h.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random registers, commits, resets and status against the model."""
    h = await start(dut, 17)
    rng = random.Random(17)
    await commit_orbit_len(h, 4)
    h.source = HeaderSource(h.cycle + 4, 4, rng.randrange(4096), 0)
    h.noise = 0.1
    apb = h.apb_free
    # let the first master drop psel before the second one starts
    await h.cycles(2)
    addrs = [REG[n] for n in STAGING] + [res_addr(i) for i in range(RES_N)] \
        + [cdf_addr(i) for i in range(CDF_N)] + [REG[n] for n in REG] \
        + [ARRAY["COUNT"][0] + 4 * i for i in range(len(COUNTERS))] + [0x030, 0x800]
    for step in range(300):
        what = rng.random()
        addr = rng.choice(addrs)
        if what < 0.45:
            await apb.read(addr)
        elif what < 0.9:
            value = rng.getrandbits(32)
            if addr == REG["CTRL"]:
                value &= 5 if rng.random() < 0.9 else 7
            if addr == REG["ORBIT_LEN"]:
                value = rng.randrange(2, 7)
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
    await h.cycles(2 * FRAME)
    h.finish(min_events=10)


if __name__ == "__main__":
    sources = tqrun.read_filelist(tqrun.RTL / "tq_ctrl.f")
    sources.append(str(tqrun.ROOT / "dv" / "sva" / "tq_ctrl_chk.sv"))
    tqrun.run_bench("ctrl", "tq_ctrl", sources, "tb_ctrl", HERE)
