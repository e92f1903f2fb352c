# =============================================================================
# tb_pv_ingress.py : tq_pv_ingress and tq_pv_hist unit testbench
# =============================================================================
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

# -----------------------------------------------------------------------------
# Frame, word and record layout
# -----------------------------------------------------------------------------
FRAME = 48
LAST = 47
T_COPY = 51
NLINK = 3

PT_W = 14
ETA_W = 12
Z0_W = 10
WT_W = 16
HIST_W = 22
BX_W = 12
CFG_W = 69
CFG_PT_MIN = (0, 14)
CFG_PT_MAX = (14, 14)
CFG_ETA_MAX = (28, 12)

DROP, OPEN, CLOSED = 0, 1, 2


def field(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def header_word(rng, bx, orbit):
    word = rng.getrandbits(64) & ~((1 << 13) - 1)
    return word | field(bx, 0, BX_W) | field(orbit, 12, 1)


def track_word(rng, pt, eta, z0):
    word = rng.getrandbits(64)
    word &= ~(((1 << 26) - 1) | (((1 << Z0_W) - 1) << 37))
    return word | field(pt, 0, PT_W) | field(eta, 14, ETA_W) | field(z0, 37, Z0_W)


def cfg_word(rng, pt_min, pt_max, eta_max):
    word = rng.getrandbits(CFG_W) & ~((1 << 40) - 1)
    return word | field(pt_min, *CFG_PT_MIN) | field(pt_max, *CFG_PT_MAX) | \
        field(eta_max, *CFG_ETA_MAX)


# -----------------------------------------------------------------------------
# Reference model, from the interface and design specifications
# -----------------------------------------------------------------------------
class Model:
    """Cycle model of the ingress and histogram outputs.

    The link word enters the input register on the cycle after the port,
    frame checks and selection are seen one cycle later, the merged lanes and
    selection count two cycles later, and the histograms add the lanes on
    the cycle they are presented.
    """

    def __init__(self, shift):
        self.shift = shift
        self.nbin = 1 << (Z0_W - shift)
        self.inreg = [(0, 0, 0, 0)] * NLINK
        self.link = [DROP] * NLINK
        self.align = [0] * NLINK
        self.proto = [0] * NLINK
        self.sel = [None] * NLINK
        self.lanes = [None] * NLINK
        self.count = 0
        self.fill = [0] * self.nbin
        self.search = [0] * self.nbin

    def bin_of(self, z0):
        return (signed(z0, Z0_W) + 512) >> self.shift

    def frame_check(self, s, cyc):
        """Outcome of the beat in the input register of link s."""
        valid, data, last, user = self.inreg[s]
        state = self.link[s]
        accept = align = proto = 0
        if not cyc.frame_on:
            return DROP, 0, 0, 0
        header = valid and user
        if cyc.frame_cycle == 0:
            if header:
                state = CLOSED if last else OPEN
                align = int(bits(data, 0, BX_W) != cyc.bx or bits(data, 12, 1) != cyc.orbit)
            else:
                state = DROP
                proto = 1
            return state, accept, align, proto
        if header:
            proto = int(state != DROP)
            state = DROP
        elif valid:
            if state == OPEN:
                accept = 1
                if last:
                    state = CLOSED
            elif state == CLOSED:
                proto = 1
        if cyc.frame_cycle == LAST and state == OPEN:
            proto = 1
        return state, accept, align, proto

    def select(self, data, bank):
        pt = bits(data, 0, PT_W)
        eta = signed(bits(data, 14, ETA_W), ETA_W)
        z0 = bits(data, 37, Z0_W)
        if pt < bits(bank, *CFG_PT_MIN) or abs(eta) > bits(bank, *CFG_ETA_MAX):
            return None
        return (min(pt, bits(bank, *CFG_PT_MAX)), self.bin_of(z0))

    @staticmethod
    def merge(sel):
        lanes = [None] * NLINK
        for s, track in enumerate(sel):
            if track is None:
                continue
            owner = min(t for t in range(NLINK) if sel[t] is not None and sel[t][1] == track[1])
            weight = lanes[owner][0] if lanes[owner] else 0
            lanes[owner] = (weight + track[0], track[1])
        return lanes

    def step(self, cyc):
        """Advance over the clock edge that ends cycle cyc."""
        if not cyc.rst_n:
            self.__init__(self.shift)
            self.inreg = [(0, d, last, u) for _, d, last, u in cyc.links]
            return
        increment = [0] * self.nbin
        for lane in self.lanes:
            if lane:
                increment[lane[1]] += lane[0]
        if cyc.copy:
            self.search = list(self.fill)
            self.fill = increment
        else:
            self.fill = [f + i for f, i in zip(self.fill, increment)]

        self.lanes = self.merge(self.sel)
        self.count = sum(t is not None for t in self.sel)

        bank = cyc.banks[cyc.epoch]
        sel = []
        for s in range(NLINK):
            state, accept, align, proto = self.frame_check(s, cyc)
            self.link[s] = state
            self.align[s] = align
            self.proto[s] = proto
            sel.append(self.select(self.inreg[s][1], bank) if accept else None)
        self.sel = sel
        self.inreg = list(cyc.links)

    def outputs(self):
        return dict(
            hdr=[(v and u, bits(d, 12, 1), bits(d, 0, BX_W)) for v, d, _, u in self.inreg],
            align=list(self.align), proto=list(self.proto), lanes=list(self.lanes),
            count=self.count, search=list(self.search))


# -----------------------------------------------------------------------------
# Stimulus plan, one entry per cycle
# -----------------------------------------------------------------------------
class Cycle:
    def __init__(self, rng):
        self.rst_n = 1
        self.frame_on = 0
        self.frame_cycle = rng.randrange(64)
        self.epoch = 0
        self.bx = rng.getrandbits(BX_W)
        self.orbit = rng.randrange(2)
        self.banks = [0, 0]
        self.copy = 0
        # tvalid, tdata, tlast, tuser of each link; tvalid low carries noise
        self.links = [(0, rng.getrandbits(64), rng.randrange(2), rng.randrange(2))
                      for _ in range(NLINK)]


class Plan:
    def __init__(self, rng, ncycles, shift):
        self.rng = rng
        self.shift = shift
        self.cycles = [Cycle(rng) for _ in range(ncycles)]
        self.events = []

    def reset(self, first, last):
        for c in range(first, min(last, len(self.cycles))):
            self.cycles[c].rst_n = 0

    def align(self, header, nevents, epochs=None, copies=True):
        """tq_pv_ctrl's frame position and copy strobe for events from header on."""
        rng = self.rng
        bx = rng.getrandbits(BX_W)
        for e in range(nevents):
            h = header + FRAME * e
            orbit = int(e == 0 or rng.random() < 0.2)
            epoch = epochs[e] if epochs else 0
            self.events.append(dict(header=h, bx=bx, orbit=orbit, epoch=epoch))
            for k in range(FRAME):
                c = h + 1 + k
                if c >= len(self.cycles):
                    break
                cyc = self.cycles[c]
                cyc.frame_on = 1
                cyc.frame_cycle = k
                cyc.bx = bx
                cyc.orbit = orbit
                cyc.epoch = epoch
            if copies and h + T_COPY < len(self.cycles):
                self.cycles[h + T_COPY].copy = 1
            bx = (bx + 6) % 4096
        return self.events[-nevents:]

    def configure(self, banks_of_epoch):
        """The epoch's bank is held; the other one changes every cycle."""
        for cyc in self.cycles:
            banks = [self.rng.getrandbits(CFG_W), self.rng.getrandbits(CFG_W)]
            banks[cyc.epoch] = banks_of_epoch[cyc.epoch]
            cyc.banks = banks

    def beat(self, c, s, value):
        if 0 <= c < len(self.cycles):
            self.cycles[c].links[s] = value

    def packet(self, event, s, tracks, bx_error=False, orbit_error=False, no_header=False,
               header_last=False, drop_last=False, extra=(), headers=()):
        """Beats of link s for one event; tracks is a list of (cycle, word)."""
        rng = self.rng
        h = event["header"]
        bx = event["bx"] ^ (1 << rng.randrange(BX_W)) if bx_error else event["bx"]
        orbit = event["orbit"] ^ int(orbit_error)
        if no_header:
            kind = rng.randrange(2)
            self.beat(h, s, (kind, rng.getrandbits(64), rng.randrange(2), 0))
        else:
            self.beat(h, s, (1, header_word(rng, bx, orbit), int(header_last), 1))
        tracks = sorted(tracks)
        for i, (k, word) in enumerate(tracks):
            last = int(i == len(tracks) - 1 and not drop_last)
            self.beat(h + k, s, (1, word, last, 0))
        for k, word, last in extra:
            self.beat(h + k, s, (1, word, last, 0))
        for k in headers:
            self.beat(h + k, s, (1, header_word(rng, rng.getrandbits(BX_W), rng.randrange(2)),
                                 rng.randrange(2), 1))


class Tracks:
    """Track fields that sit on the cut edges and share bins across links."""

    def __init__(self, rng, shift, bank):
        self.rng = rng
        self.shift = shift
        self.pt_min = bits(bank, *CFG_PT_MIN)
        self.pt_max = bits(bank, *CFG_PT_MAX)
        self.eta_max = bits(bank, *CFG_ETA_MAX)
        self.centres = [rng.randrange(1024) for _ in range(3)]

    def word(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.3:
            pt = rng.choice([self.pt_min - 1, self.pt_min, self.pt_min + 1, self.pt_max - 1,
                             self.pt_max, self.pt_max + 1, 0, (1 << PT_W) - 1])
            pt = max(0, min((1 << PT_W) - 1, pt))
        else:
            pt = rng.randrange(1 << rng.choice([6, 9, 14]))
        if rng.random() < 0.3:
            eta = rng.choice([self.eta_max, -self.eta_max, self.eta_max + 1, -self.eta_max - 1,
                              -2048, 2047, 0])
            eta = max(-2048, min(2047, eta))
        else:
            eta = rng.randrange(-2048, 2048)
        if rng.random() < 0.6:
            base = rng.choice(self.centres) & ~((1 << self.shift) - 1)
            z0 = base | rng.randrange(1 << self.shift)
        else:
            z0 = rng.randrange(1024)
        return track_word(rng, pt, eta, z0)

    def packet(self, count, first=1):
        cycles = sorted(self.rng.sample(range(first, FRAME), count))
        return [(k, self.word()) for k in cycles]


def random_bank(rng):
    pt_min = rng.choice([0, 1, 8, rng.randrange(1 << 10), (1 << PT_W) - 1])
    pt_max = rng.choice([512, 0, pt_min, rng.randrange(1 << PT_W), (1 << PT_W) - 1])
    eta_max = rng.choice([550, 0, 2047, 2048, 4095, rng.randrange(4096)])
    return cfg_word(rng, pt_min, pt_max, eta_max)


# -----------------------------------------------------------------------------
# Run and compare
# -----------------------------------------------------------------------------
async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
    nbin = len(dut.search) // HIST_W
    return Z0_W - (nbin.bit_length() - 1)


def apply(dut, cyc):
    dut.rst_n.value = cyc.rst_n
    dut.frame_on.value = cyc.frame_on
    dut.frame_cycle.value = cyc.frame_cycle
    dut.frame_epoch.value = cyc.epoch
    dut.exp_bx.value = cyc.bx
    dut.exp_orbit.value = cyc.orbit
    dut.cfg_bank0.value = cyc.banks[0]
    dut.cfg_bank1.value = cyc.banks[1]
    dut.copy.value = cyc.copy
    tvalid = tdata = tlast = tuser = 0
    for s, (v, d, last, u) in enumerate(cyc.links):
        tvalid |= v << s
        tdata |= d << (64 * s)
        tlast |= last << s
        tuser |= u << s
    dut.s_trk_tvalid.value = tvalid
    dut.s_trk_tdata.value = tdata
    dut.s_trk_tlast.value = tlast
    dut.s_trk_tuser.value = tuser


def lane_value(lane, shift):
    if lane is None:
        return 0
    bin_w = Z0_W - shift
    return lane[0] | (lane[1] << WT_W) | (1 << (WT_W + bin_w))


async def run(dut, plan):
    """Drive the plan and compare every output on every cycle after a reset."""
    shift = plan.shift
    lane_w = WT_W + Z0_W - shift + 1
    model = Model(shift)
    armed = False
    errors = []
    seen = dict(align=0, proto=0, selected=0, merged=0, copies=0, search=0, hdr=0)
    for c, cyc in enumerate(plan.cycles):
        await FallingEdge(dut.clk)
        if armed:
            want = model.outputs()
            hv = int(dut.hdr_valid.value)
            ho = int(dut.hdr_orbit.value)
            hb = int(dut.hdr_bx.value)
            for s, (valid, orbit, bx) in enumerate(want["hdr"]):
                got = ((hv >> s) & 1, (ho >> s) & 1, (hb >> (BX_W * s)) & 0xFFF)
                if got[0] != int(bool(valid)) or (valid and got[1:] != (orbit, bx)):
                    errors.append(f"cycle {c} link {s}: header {got}, expected "
                                  f"{(int(bool(valid)), orbit, bx)}")
                seen["hdr"] += int(bool(valid))
            for name in ("align", "proto"):
                value = int(getattr(dut, f"stat_{name}_err").value)
                got = [(value >> s) & 1 for s in range(NLINK)]
                if got != want[name]:
                    errors.append(f"cycle {c}: stat_{name}_err {got}, expected {want[name]}")
                seen[name] += sum(want[name])
            count = int(dut.stat_sel_count.value)
            if count != want["count"]:
                errors.append(f"cycle {c}: stat_sel_count {count}, expected {want['count']}")
            seen["selected"] += want["count"]
            lanes = int(dut.lanes.value)
            for s, lane in enumerate(want["lanes"]):
                got = (lanes >> (lane_w * s)) & ((1 << lane_w) - 1)
                if got != lane_value(lane, shift):
                    errors.append(f"cycle {c} lane {s}: {got:x}, expected "
                                  f"{lane_value(lane, shift):x}")
            seen["merged"] += want["count"] - sum(lane is not None for lane in want["lanes"])
            search = int(dut.search.value)
            expect = 0
            for b, value in enumerate(want["search"]):
                expect |= value << (HIST_W * b)
            if search != expect:
                wrong = [b for b in range(model.nbin)
                         if (search >> (HIST_W * b)) & ((1 << HIST_W) - 1) != want["search"][b]]
                errors.append(f"cycle {c}: search differs in bins {wrong[:8]}")
            seen["search"] += int(expect != 0)
        apply(dut, cyc)
        model.step(cyc)
        armed = armed or not cyc.rst_n
        seen["copies"] += cyc.copy
        if len(errors) > 30:
            break
    for line in errors[:30]:
        dut._log.error(line)
    assert armed, "the plan never reset the design"
    assert not errors, f"{len(errors)} mismatches"
    dut._log.info(f"observed {seen}")
    return seen


def traffic(plan, events, banks, error_rate=0.0, occupancy=None):
    """Random packets on every link of every event, with framing faults."""
    rng = plan.rng
    for event in events:
        source = Tracks(rng, plan.shift, banks[event["epoch"]])
        for s in range(NLINK):
            count = occupancy if occupancy is not None else rng.choice(
                [0, 1, rng.randrange(48), 47, rng.randrange(12)])
            faults = {}
            if rng.random() < error_rate:
                kind = rng.choice(["bx_error", "orbit_error", "no_header", "header_last",
                                   "drop_last", "extra", "headers"])
                if kind == "extra":
                    faults["extra"] = [(rng.randrange(1, FRAME), source.word(), rng.randrange(2))]
                elif kind == "headers":
                    faults["headers"] = [rng.randrange(1, FRAME)]
                else:
                    faults[kind] = True
            plan.packet(event, s, source.packet(count), **faults)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_events(dut):
    """Aligned events with random occupancy, cut edges, epochs and framing faults."""
    shift = await setup(dut)
    rng = random.Random(11)
    nevents = 14
    start = 5
    plan = Plan(rng, start + FRAME * nevents + 60, shift)
    plan.reset(0, 3)
    epochs = [(e // 3) % 2 for e in range(nevents)]
    # the default cuts in one bank, so that most events select tracks
    banks = [cfg_word(rng, 8, 512, 550), random_bank(rng)]
    events = plan.align(start, nevents, epochs)
    plan.configure(banks)
    traffic(plan, events, banks, error_rate=0.25)
    seen = await run(dut, plan)
    assert seen["selected"] > 100 and seen["merged"] > 0 and seen["proto"] > 0
    assert seen["align"] > 0 and seen["copies"] >= nevents - 1


@cocotb.test()
async def full_bins(dut):
    """Every link full with the largest weight in one bin, and same-bin pairs."""
    shift = await setup(dut)
    rng = random.Random(12)
    nevents = 4
    start = 3
    plan = Plan(rng, start + FRAME * nevents + 60, shift)
    plan.reset(0, 2)
    top = (1 << PT_W) - 1
    banks = [cfg_word(rng, 0, top, 4095), cfg_word(rng, 1, 200, 2048)]
    events = plan.align(start, nevents, [0, 1, 0, 1])
    plan.configure(banks)
    for e, event in enumerate(events):
        for s in range(NLINK):
            tracks = []
            for k in range(1, FRAME):
                # event 0 puts every track in the top bin; the others pair links
                if e == 0:
                    z0 = 511 - rng.randrange(1 << shift)
                    word = track_word(rng, top, -2048, z0)
                else:
                    z0 = [0, 0, 512][s] if e % 2 else [5, 900, 5][s]
                    word = track_word(rng, rng.choice([top, 1, 200, 201]),
                                      rng.choice([-2048, 2047]), z0 ^ rng.randrange(1 << shift))
                tracks.append((k, word))
            plan.packet(event, s, tracks)
    seen = await run(dut, plan)
    assert seen["selected"] > 300 and seen["merged"] > 100


@cocotb.test()
async def framing_faults(dut):
    """Directed framing cases on one link while the others run clean."""
    shift = await setup(dut)
    rng = random.Random(13)
    cases = [
        dict(no_header=True),
        dict(header_last=True),
        dict(drop_last=True),
        dict(bx_error=True),
        dict(orbit_error=True),
        dict(bx_error=True, orbit_error=True, drop_last=True),
        dict(headers=[1]),
        dict(headers=[47]),
        dict(headers=[20, 30]),
        dict(no_header=True, headers=[5]),
        dict(header_last=True, headers=[10]),
    ]
    nevents = len(cases) * NLINK
    start = 4
    plan = Plan(rng, start + FRAME * nevents + 60, shift)
    plan.reset(0, 3)
    banks = [cfg_word(rng, 0, 4000, 4095), cfg_word(rng, 16, 300, 550)]
    events = plan.align(start, nevents, [e % 2 for e in range(nevents)])
    plan.configure(banks)
    for e, event in enumerate(events):
        faulty = e % NLINK
        case = cases[e // NLINK]
        source = Tracks(rng, shift, banks[event["epoch"]])
        for s in range(NLINK):
            count = rng.choice([1, 5, 30, 47 if s != faulty else 40])
            tracks = source.packet(count)
            faults = dict(case) if s == faulty else {}
            if s == faulty and e % 2:
                # a track after the packet has closed
                faults["extra"] = [(rng.randrange(tracks[-1][0] + 1, FRAME + 1) % FRAME or 47,
                                    source.word(), 0)]
            if s != faulty and e % 5 == 0:
                # one track, on the frame's last cycle
                tracks = [(LAST, source.word())]
            plan.packet(event, s, tracks, **faults)
    seen = await run(dut, plan)
    assert seen["proto"] >= nevents and seen["align"] >= 3


@cocotb.test()
async def frame_off(dut):
    """Traffic while frame_on is low is neither accepted nor counted."""
    shift = await setup(dut)
    rng = random.Random(14)
    start = 2
    plan = Plan(rng, start + FRAME * 6 + 60, shift)
    plan.reset(0, 2)
    banks = [cfg_word(rng, 0, 4000, 4095), cfg_word(rng, 0, 4000, 4095)]
    # the packets are framed, but no aligned event covers them until the fifth
    ghosts = [dict(header=start + FRAME * e, bx=rng.getrandbits(BX_W), orbit=1, epoch=0)
              for e in range(4)]
    events = plan.align(start + FRAME * 4, 2, copies=True)
    plan.configure(banks)
    traffic(plan, ghosts + events, banks, error_rate=0.5)
    for c in range(start, start + FRAME * 4):
        plan.cycles[c].copy = int(rng.random() < 0.05)
    seen = await run(dut, plan)
    assert seen["selected"] > 0


@cocotb.test()
async def reset_mid_event(dut):
    """Datapath reset in mid-traffic, then re-alignment on a later header."""
    shift = await setup(dut)
    rng = random.Random(15)
    nevents = 9
    start = 3
    plan = Plan(rng, start + FRAME * nevents + 60, shift)
    plan.reset(0, 2)
    banks = [random_bank(rng), random_bank(rng)]
    events = plan.align(start, nevents, [e % 2 for e in range(nevents)])
    plan.configure(banks)
    traffic(plan, events, banks, error_rate=0.1, occupancy=40)

    # one-cycle reset on the copy cycle and on a track cycle, then a longer
    # one; tq_pv_ctrl holds the frame off until the next header
    for e, offset, length in ((1, T_COPY, 1), (3, 20, 1), (5, 2, 4)):
        first = start + FRAME * e + offset
        plan.reset(first, first + length)
        resume = start + FRAME * (e + 1) if offset < FRAME else start + FRAME * (e + 2)
        for c in range(first, resume + 1):
            plan.cycles[c].frame_on = 0
        for c in range(first, resume + T_COPY):
            plan.cycles[c].copy = 0
    seen = await run(dut, plan)
    assert seen["selected"] > 0 and seen["search"] > 0


@cocotb.test()
async def copy_any_cycle(dut):
    """Copy strobes on random cycles; every increment lands in one copy."""
    shift = await setup(dut)
    rng = random.Random(16)
    nevents = 6
    start = 3
    plan = Plan(rng, start + FRAME * nevents + 60, shift)
    plan.reset(0, 2)
    banks = [cfg_word(rng, 0, 9000, 4095), cfg_word(rng, 0, 9000, 4095)]
    events = plan.align(start, nevents, copies=False)
    plan.configure(banks)
    traffic(plan, events, banks, occupancy=47)
    for cyc in plan.cycles:
        cyc.copy = int(rng.random() < 0.1)
    seen = await run(dut, plan)
    assert seen["copies"] > 20 and seen["search"] > 20


if __name__ == "__main__":
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "common"))
    import tqrun

    here = pathlib.Path(__file__).resolve().parent
    sources = tqrun.read_filelist(tqrun.RTL / "tq_pv_ingress.f")
    sources += tqrun.read_filelist(tqrun.RTL / "tq_pv_hist.f")
    sources += [here / "tq_pv_front_tb.v",
                here.parents[1] / "sva" / "tq_pv_ingress_chk.sv",
                here.parents[1] / "sva" / "tq_pv_hist_chk.sv"]
    tqrun.run_bench("pv_ingress", "tq_pv_front_tb", sources, "tb_pv_ingress", here)
    # layout size
    tqrun.run_bench("pv_ingress_b5", "tq_pv_front_tb", sources, "tb_pv_ingress", here,
                    extra_args=["-DTQV_BIN_SHIFT=5"])
