# =============================================================================
# tb_ingress.py : tq_ingress framing, routing and lane testbench
# =============================================================================
import pathlib
import random
import re
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from common import tqrun  # noqa: E402


def read_defines():
    text = (tqrun.RTL / "tq_defs.vh").read_text()
    defs = {}
    for name, value in re.findall(r"`define\s+(TQ_\w+)\s+\(?(-?\d+)\)?\s*$", text, re.M):
        defs[name] = int(value)
    return defs


D = read_defines()
NREG = D["TQ_NREG"]
NPORT = D["TQ_NPORT"]
FRAME = D["TQ_FRAME"]
PT_W = D["TQ_PT_W"]
LOC_W = D["TQ_LOC_W"]
Z0_W = D["TQ_Z0_W"]
BX_W = D["TQ_BX_W"]
TAG_W = D["TQ_TAG_W"]
CFG_W = D["TQ_CFG_W"]
T_EVT = D["TQ_T_ING_EVT"]
LANE_DELAY = 3
PHI_CTR_W = 11

# Geometry of the design specification, section "Regions"
ETA_CTR = (-288, 288)
PHI_CTR = (-160, 0, 160)
EXT_ETA, EXT_PHI = 360, 152
CORE_ETA, CORE_PHI = 288, 80

# name, first port, links, record width, capacity
TYPES = [
    ("trk", 0, D["TQ_NTRK_LINK"], D["TQ_TRK_W"], D["TQ_NTRK"]),
    ("had", 3, D["TQ_NHAD_LINK"], D["TQ_CL_W"], D["TQ_NHAD"]),
    ("em", 5, D["TQ_NEM_LINK"], D["TQ_CL_W"], D["TQ_NEM"]),
    ("mu", 7, D["TQ_NMU_LINK"], D["TQ_CL_W"], D["TQ_NMU"]),
]
PORT_NAMES = ["trk0", "trk1", "trk2", "had0", "had1", "em0", "em1", "mu"]
PORT_TYPE = {}
for _name, _first, _links, _w, _c in TYPES:
    for _k in range(_links):
        PORT_TYPE[_first + _k] = (_name, _k)


# =============================================================================
# Reference model
# =============================================================================
def wrap(x):
    while x >= 720:
        x -= 1440
    while x < -720:
        x += 1440
    return x


def sign(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def obj_word(pt, eta, phi, z0, junk=0):
    return ((pt & 0x3FFF) | ((eta & 0xFFF) << 14) | ((phi & 0x7FF) << 26)
            | ((z0 & 0x3FF) << 37) | (junk << 47))


def hdr_word(bx, orbit, junk=0):
    return (bx & 0xFFF) | (orbit << 12) | (junk << 13)


def route(word, phi_ctr, is_track):
    """Region records of one object word: {region: record}."""
    pt = word & 0x3FFF
    eta = sign(word >> 14, 12)
    phi = sign(word >> 26, 11)
    z0 = (word >> 37) & 0x3FF
    s = wrap(phi - phi_ctr)
    out = {}
    for i in range(2):
        leta = eta - ETA_CTR[i]
        for j in range(3):
            lphi = s - PHI_CTR[j]
            if -EXT_ETA <= leta < EXT_ETA and -EXT_PHI <= lphi < EXT_PHI:
                core = int(-CORE_ETA <= leta < CORE_ETA and -CORE_PHI <= lphi < CORE_PHI)
                rec = pt | ((leta & 0x3FF) << 14) | ((lphi & 0x3FF) << 24)
                if is_track:
                    rec |= (z0 << 34) | (core << 44)
                else:
                    rec |= core << 34
                out[3 * i + j] = rec
    return out


DROP, OPEN, CLOSED = "drop", "open", "closed"


class Model:
    """Cycle model of the ingress contract, one port cycle at a time."""

    def __init__(self):
        self.state = [DROP] * NPORT
        self.pos = None
        self.tag = 0
        self.phi_ctr = 0
        self.bx = 0
        self.orbit = 0
        self.event = None
        self.lanes = {}
        self.sof = {}
        self.evt = {}
        self.align = [0] * NPORT
        self.proto = [0] * NPORT
        self.oos = 0
        self.accepted = 0
        self.regions_hit = {}

    def step(self, t, beats, ctrl, banks):
        """beats: port cycle t; ctrl and banks: inputs of cycle t + 1."""
        run, hdr, tag, bx, orbit = ctrl
        if not run:
            self.pos = None
            self.state = [DROP] * NPORT
        elif hdr:
            self.pos = 0
            self.tag = tag
            self.bx = bx
            self.orbit = orbit
            self.event = {"tag": tag, "err": False,
                          "routed": {n: [0] * NREG for n, _, _, _, _ in TYPES}}
            self.sof[t + LANE_DELAY] = tag
        elif self.pos is not None and self.pos < FRAME - 1:
            self.pos += 1
        else:
            self.pos = None

        lanes = {n: [[] for _ in range(NREG)] for n, _, _, _, _ in TYPES}
        for p in range(NPORT):
            valid, user, last, data = beats[p]
            err = False
            accept = False
            if self.pos is None:
                self.state[p] = DROP
            elif self.pos == 0:
                if valid and user:
                    self.state[p] = CLOSED if last else OPEN
                    if (data & 0xFFF) != self.bx or ((data >> 12) & 1) != self.orbit:
                        self.align[p] += 1
                else:
                    err = True
                    self.state[p] = DROP
            else:
                if valid and user:
                    err = self.state[p] != DROP
                    self.state[p] = DROP
                elif valid:
                    if self.state[p] == OPEN:
                        accept = True
                        if last:
                            self.state[p] = CLOSED
                    elif self.state[p] == CLOSED:
                        err = True
                if self.pos == FRAME - 1 and self.state[p] == OPEN:
                    err = True
            if err:
                self.proto[p] += 1
                self.event["err"] = True
            if accept:
                self.accepted += 1
                name, link = PORT_TYPE[p]
                # the bank of the frame's epoch, as seen when the object is decoded
                phi_ctr = sign(banks[self.tag >> 8], PHI_CTR_W)
                regions = route(data, phi_ctr, name == "trk")
                self.regions_hit[len(regions)] = self.regions_hit.get(len(regions), 0) + 1
                if not regions:
                    self.oos += 1
                for r, rec in regions.items():
                    lanes[name][r].append((rec & 0x3FFF, link, rec))
                    self.event["routed"][name][r] += 1

        # stable pT sort of the cycle's objects per region and type
        out = {}
        for name, _, _, _, _ in TYPES:
            out[name] = [[o[2] for o in sorted(objs, key=lambda o: (-o[0], o[1]))]
                         for objs in lanes[name]]
        self.lanes[t + LANE_DELAY] = out

        if self.pos == FRAME - 1:
            ev = self.event
            drops = {}
            for name, _, _, _, cap in TYPES:
                drops[name] = sum(max(0, n - cap) for n in ev["routed"][name])
            self.evt[t + T_EVT - (FRAME - 1)] = (ev["tag"], int(ev["err"]), drops)


# =============================================================================
# Stimulus
# =============================================================================
class Stim:
    def __init__(self, rng, cycles, phi_ctr=(0, 0)):
        self.rng = rng
        self.cycles = cycles
        self.beats = [[(0, rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(64))
                       for _ in range(NPORT)] for _ in range(cycles)]
        self.ctrl = [(0, 0, rng.getrandbits(TAG_W), rng.getrandbits(BX_W), rng.getrandbits(1))
                     for _ in range(cycles)]
        self.banks = [self.bank_pair(phi_ctr) for _ in range(cycles)]

    def bank_pair(self, phi_ctr):
        pair = []
        for ctr in phi_ctr:
            rest = self.rng.getrandbits(CFG_W - PHI_CTR_W)
            pair.append((rest << PHI_CTR_W) | (ctr & ((1 << PHI_CTR_W) - 1)))
        return tuple(pair)

    def set_banks(self, start, phi_ctr):
        for t in range(start, self.cycles):
            self.banks[t] = self.bank_pair(phi_ctr)

    def run(self, start, stop=None, value=1):
        stop = self.cycles if stop is None else stop
        for t in range(start, stop):
            _, hdr, tag, bx, orbit = self.ctrl[t]
            self.ctrl[t] = (value, hdr, tag, bx, orbit)

    def event(self, t0, tag, bx, orbit):
        """Header of an event at port cycle t0: ing_hdr on t0 + 1."""
        run = self.ctrl[t0 + 1][0]
        self.ctrl[t0 + 1] = (run, 1, tag, bx, orbit)

    def beat(self, t, port, user, last, data):
        self.beats[t][port] = (1, user, last, data)

    def packet(self, t0, port, words, bx, orbit, cycles=None, last=True):
        """Header on t0, then the words on the given or random cycles 1..47."""
        self.beat(t0, port, 1, int(last and not words), hdr_word(bx, orbit, self.rng.getrandbits(51)))
        if cycles is None:
            cycles = sorted(self.rng.sample(range(1, FRAME), len(words)))
        for n, (c, w) in enumerate(zip(cycles, words)):
            self.beat(t0 + c, port, 0, int(last and n == len(words) - 1), w)


def model_run(stim):
    model = Model()
    for t in range(stim.cycles - 1):
        model.step(t, stim.beats[t], stim.ctrl[t + 1],
                   [b & ((1 << PHI_CTR_W) - 1) for b in stim.banks[t + 1]])
    return model


# =============================================================================
# Driver and monitor
# =============================================================================
def port_signal(dut, p, field):
    return getattr(dut, f"s_{PORT_NAMES[p]}_{field}")


async def drive_and_check(dut, stim, model):
    errors = []
    align = [0] * NPORT
    proto = [0] * NPORT
    oos = 0
    lanes_seen = 0
    evts_seen = 0
    for t in range(stim.cycles):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for p in range(NPORT):
            valid, user, last, data = stim.beats[t][p]
            port_signal(dut, p, "tvalid").value = valid
            port_signal(dut, p, "tuser").value = user
            port_signal(dut, p, "tlast").value = last
            port_signal(dut, p, "tdata").value = data
        run, hdr, tag, bx, orbit = stim.ctrl[t]
        dut.ing_run.value = run
        dut.ing_hdr.value = hdr
        dut.ing_tag.value = tag
        dut.ing_bx_exp.value = bx
        dut.ing_orbit_exp.value = orbit
        dut.cfg_bank0.value = stim.banks[t][0]
        dut.cfg_bank1.value = stim.banks[t][1]
        await RisingEdge(dut.clk)
        await ReadOnly()
        now = t + 1

        # headers of port cycle t
        hv = dut.hdr_valid.value.to_unsigned()
        ho = dut.hdr_orbit.value.to_unsigned()
        hb = dut.hdr_bx.value.to_unsigned()
        for p in range(NPORT):
            valid, user, _, data = stim.beats[t][p]
            want = valid & user
            if (hv >> p) & 1 != want:
                errors.append(f"cycle {now}: hdr_valid[{p}] {(hv >> p) & 1} != {want}")
            elif want:
                if (ho >> p) & 1 != (data >> 12) & 1 or (hb >> (12 * p)) & 0xFFF != data & 0xFFF:
                    errors.append(f"cycle {now}: header fields of port {p}")

        # error pulses and counts, timing free
        ae = dut.ing_stat_align_err.value.to_unsigned()
        pe = dut.ing_stat_proto_err.value.to_unsigned()
        for p in range(NPORT):
            align[p] += (ae >> p) & 1
            proto[p] += (pe >> p) & 1
        oos += dut.ing_stat_oos.value.to_unsigned()

        # lanes
        sof = int(dut.lane_sof.value)
        if sof != int(now in model.sof):
            errors.append(f"cycle {now}: lane_sof {sof}")
        elif sof and dut.lane_tag.value.to_unsigned() != model.sof[now]:
            errors.append(f"cycle {now}: lane_tag {dut.lane_tag.value.to_unsigned():#x}"
                          f" != {model.sof[now]:#x}")
        want = model.lanes.get(now)
        for name, _, links, width, _ in TYPES:
            data = getattr(dut, f"lane_{name}").value.to_unsigned()
            vbits = getattr(dut, f"lane_{name}_valid").value.to_unsigned()
            for r in range(NREG):
                recs = want[name][r] if want else []
                wv = (1 << len(recs)) - 1
                gv = (vbits >> (r * links)) & ((1 << links) - 1)
                if gv != wv:
                    errors.append(f"cycle {now}: {name} region {r} valid {gv:#x} != {wv:#x}")
                    continue
                for k, rec in enumerate(recs):
                    lanes_seen += 1
                    got = (data >> ((r * links + k) * width)) & ((1 << width) - 1)
                    if got != rec:
                        errors.append(f"cycle {now}: {name} region {r} lane {k} "
                                      f"{got:#x} != {rec:#x}")

        # event status
        ev = int(dut.ing_evt_valid.value)
        if ev != int(now in model.evt):
            errors.append(f"cycle {now}: ing_evt_valid {ev}")
        elif ev:
            evts_seen += 1
            tag, err, drops = model.evt[now]
            got = (dut.ing_evt_tag.value.to_unsigned(), int(dut.ing_evt_link_err.value),
                   {n: getattr(dut, f"ing_evt_drop_{n}").value.to_unsigned()
                    for n, _, _, _, _ in TYPES})
            if got != (tag, err, drops):
                errors.append(f"cycle {now}: event status {got} != {(tag, err, drops)}")

    if align != model.align:
        errors.append(f"alignment errors {align} != {model.align}")
    if proto != model.proto:
        errors.append(f"protocol errors {proto} != {model.proto}")
    if oos != model.oos:
        errors.append(f"out-of-sector {oos} != {model.oos}")
    for e in errors[:25]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} mismatches"
    return lanes_seen, evts_seen


async def setup(dut):
    dut.rst_n.value = 0
    dut.ing_run.value = 0
    dut.ing_hdr.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)


def events_at(stim, t0, count, bx0=100, orbit_first=1, epoch=0):
    """Back-to-back events from port cycle t0, with ing_run high over their frames."""
    stim.run(t0 + 1, t0 + FRAME * count + 1)
    out = []
    for n in range(count):
        t = t0 + FRAME * n
        tag = (epoch << 8) | (n & 0xFF)
        bx = (bx0 + 6 * n) & 0xFFF
        orbit = int(n == 0 and orbit_first)
        stim.event(t, tag, bx, orbit)
        out.append((t, tag, bx, orbit))
    return out


def random_object(rng, phi_ctr, pt=None, edges=False):
    eta_edges = [-649, -648, -577, -576, -73, -72, -1, 0, 71, 72, 575, 576, 647, 648]
    s_edges = [-313, -312, -241, -240, -153, -152, -81, -80, -9, -8,
               7, 8, 79, 80, 151, 152, 239, 240, 311, 312]
    if edges:
        eta = rng.choice(eta_edges)
        s = rng.choice(s_edges)
    else:
        eta = rng.randint(-700, 700)
        s = rng.randint(-340, 340)
    phi = wrap(s + phi_ctr)
    pt = rng.getrandbits(PT_W) if pt is None else pt
    return obj_word(pt, eta, phi, rng.getrandbits(Z0_W), rng.getrandbits(17))


def fill_events(stim, evs, density, phi_ctr, pt_fn=None, edges=False):
    rng = stim.rng
    for t0, _, bx, orbit in evs:
        for p in range(NPORT):
            n = sum(1 for _ in range(FRAME - 1) if rng.random() < density)
            words = [random_object(rng, phi_ctr, None if pt_fn is None else pt_fn(rng), edges)
                     for _ in range(n)]
            stim.packet(t0, p, words, bx, orbit)


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_decode_edges(dut):
    """Membership and core flags on every core and margin edge, bank 0."""
    rng = random.Random(21)
    await setup(dut)
    stim = Stim(rng, 6 * FRAME + 60, phi_ctr=(0, 333))
    evs = events_at(stim, 5, 6)
    fill_events(stim, evs, 0.7, 0, edges=True)
    model = model_run(stim)
    assert model.regions_hit.get(4, 0) > 0 and model.regions_hit.get(0, 0) > 0
    lanes, evts = await drive_and_check(dut, stim, model)
    assert lanes > 500 and evts == 6


@cocotb.test()
async def test_phi_wrap_bank1(dut):
    """Sector centre near +pi in bank 1 chosen by the epoch, the other bank changing."""
    rng = random.Random(22)
    await setup(dut)
    stim = Stim(rng, 6 * FRAME + 60, phi_ctr=(-50, 700))
    evs = events_at(stim, 5, 3, epoch=1)
    evs += events_at(stim, 5 + 3 * FRAME, 3, epoch=0)
    # The bank of an event's epoch holds stale values on its ing_hdr cycle
    # and is stable from the next cycle on, while the other bank may change
    # at any time.
    centre = (-50, 700)
    for t0, tag, _, _ in evs:
        own = tag >> 8
        for t in range(t0 + 1, min(t0 + FRAME + 1, stim.cycles)):
            pair = list(stim.bank_pair(centre))
            stale = t == t0 + 1
            if stale or t >= t0 + 20:
                values = [rng.randint(-720, 719), rng.randint(-720, 719)]
                if not stale:
                    values[own] = centre[own]
                pair = list(stim.bank_pair(values))
            stim.banks[t] = tuple(pair)
    fill_events(stim, evs[:3], 0.6, 700, edges=True)
    fill_events(stim, evs[3:], 0.6, -50, edges=True)
    model = model_run(stim)
    wrapped = sum(1 for t in range(stim.cycles) for p in range(NPORT)
                  if stim.beats[t][p][0] and not stim.beats[t][p][1]
                  and sign(stim.beats[t][p][3] >> 26, 11) < 0 and t < evs[3][0])
    assert wrapped > 20, "no objects across the wrap"
    lanes, evts = await drive_and_check(dut, stim, model)
    assert lanes > 300 and evts == 6


@cocotb.test()
async def test_negative_centre_wrap(dut):
    """Sector centre near -pi, random objects, some outside the sector."""
    rng = random.Random(23)
    await setup(dut)
    stim = Stim(rng, 4 * FRAME + 60, phi_ctr=(-690, 0))
    evs = events_at(stim, 5, 4)
    fill_events(stim, evs, 0.5, -690)
    model = model_run(stim)
    assert model.oos > 10
    lanes, evts = await drive_and_check(dut, stim, model)
    assert lanes > 300 and evts == 4


@cocotb.test()
async def test_lane_ties_full(dut):
    """Every port busy every cycle with few pT values, ties sorted in link order."""
    rng = random.Random(24)
    await setup(dut)
    stim = Stim(rng, 4 * FRAME + 60, phi_ctr=(0, 0))
    evs = events_at(stim, 5, 4)
    fill_events(stim, evs, 1.0, 0, pt_fn=lambda r: r.choice([0, 500, 501, 0x3FFF]))
    model = model_run(stim)
    lanes, evts = await drive_and_check(dut, stim, model)
    assert lanes > 1000 and evts == 4


@cocotb.test()
async def test_drop_counts(dut):
    """Objects crowded into one or two regions overflow every list."""
    rng = random.Random(25)
    await setup(dut)
    stim = Stim(rng, 3 * FRAME + 60, phi_ctr=(0, 0))
    evs = events_at(stim, 5, 3)
    for n, (t0, _, bx, orbit) in enumerate(evs):
        for p in range(NPORT):
            words = []
            for _ in range(FRAME - 1):
                eta = rng.randint(-60, 60) if n == 1 else rng.randint(100, 500)
                s = rng.randint(-20, 20)
                words.append(obj_word(rng.getrandbits(PT_W), eta, wrap(s), 0))
            stim.packet(t0, p, words, bx, orbit)
    model = model_run(stim)
    assert all(d[2]["trk"] > 0 and d[2]["mu"] > 0 for d in model.evt.values())
    lanes, evts = await drive_and_check(dut, stim, model)
    assert evts == 3


@cocotb.test()
async def test_framing_errors(dut):
    """Each framing rule of the link framing checks, on its own port."""
    rng = random.Random(26)
    await setup(dut)
    stim = Stim(rng, 8 * FRAME + 60, phi_ctr=(0, 0))
    evs = events_at(stim, 5, 8)

    def obj():
        return random_object(rng, 0)

    for n, (t0, _, bx, orbit) in enumerate(evs):
        for p in range(NPORT):
            case = (n + p) % 9
            words = [obj() for _ in range(5)]
            if case == 0:
                stim.packet(t0, p, words, bx, orbit)
            elif case == 1:
                # header missing: the whole packet is dropped, later headers uncounted
                stim.packet(t0, p, words, bx, orbit)
                stim.beats[t0][p] = (0, 0, 0, 0)
                stim.beat(t0 + 30, p, 1, 0, hdr_word(bx, orbit))
            elif case == 2:
                # object beat in place of the header
                stim.packet(t0, p, words, bx, orbit, cycles=[3, 9, 15, 20, 40])
                stim.beat(t0, p, 0, 0, obj())
            elif case == 3:
                # header inside the frame while open
                stim.packet(t0, p, words, bx, orbit, cycles=[2, 4, 6, 30, 40])
                stim.beat(t0 + 10, p, 1, 0, hdr_word(bx, orbit))
            elif case == 4:
                # beats after tlast, two of them
                stim.packet(t0, p, words, bx, orbit, cycles=[1, 2, 3, 4, 5])
                stim.beat(t0 + 20, p, 0, 0, obj())
                stim.beat(t0 + 47, p, 0, 1, obj())
            elif case == 5:
                # tlast missing, last beat on 47
                stim.packet(t0, p, words, bx, orbit, cycles=[1, 10, 20, 30, 47], last=False)
            elif case == 6:
                # tlast missing, no beat on 47
                stim.packet(t0, p, words, bx, orbit, last=False)
                stim.beats[t0 + 47][p] = (0, 0, 0, 0)
            elif case == 7:
                # BX and orbit disagree: counted, data still used
                stim.packet(t0, p, words, (bx + 1) & 0xFFF, orbit ^ (n & 1))
            else:
                # empty packet, then a header after it is closed
                stim.packet(t0, p, [], bx, orbit)
                stim.beat(t0 + 47, p, 1, 1, hdr_word(bx, orbit))
    model = model_run(stim)
    assert all(model.proto) and all(model.align)
    assert any(e[1] for e in model.evt.values())
    lanes, evts = await drive_and_check(dut, stim, model)
    assert evts == 8


@cocotb.test()
async def test_random_beats(dut):
    """Random beats, tuser and tlast on every link."""
    rng = random.Random(27)
    await setup(dut)
    stim = Stim(rng, 6 * FRAME + 60, phi_ctr=(100, -300))
    evs = events_at(stim, 5, 3, epoch=0) + events_at(stim, 5 + 3 * FRAME, 3, epoch=1)
    for t0, _, bx, orbit in evs:
        for c in range(FRAME):
            for p in range(NPORT):
                if rng.random() < 0.6:
                    user = int(rng.random() < (0.9 if c == 0 else 0.03))
                    last = int(rng.random() < 0.08)
                    word = hdr_word(bx, orbit) if user else random_object(rng, 100)
                    stim.beat(t0 + c, p, user, last, word)
    model = model_run(stim)
    lanes, evts = await drive_and_check(dut, stim, model)
    assert evts == 6


@cocotb.test()
async def test_run_low(dut):
    """ing_run low in mid-event drops everything, then a new event realigns."""
    rng = random.Random(28)
    await setup(dut)
    stim = Stim(rng, 6 * FRAME + 60, phi_ctr=(0, 0))
    evs = events_at(stim, 5, 2)
    stim.run(5 + FRAME + 20, value=0)
    t_restart = 5 + 3 * FRAME + 7
    evs2 = events_at(stim, t_restart, 2, bx0=900)
    fill_events(stim, evs + evs2, 0.8, 0)
    # traffic while stopped, headers included, must not count
    for t in range(5 + 2 * FRAME, t_restart):
        for p in range(NPORT):
            stim.beat(t, p, int(t % FRAME == 5), 0, random_object(rng, 0))
    # the second event is cut short, so it reports nothing
    model = model_run(stim)
    assert len(model.evt) == 3
    lanes, evts = await drive_and_check(dut, stim, model)
    assert evts == 3


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-event, then events from the next header."""
    rng = random.Random(29)
    await setup(dut)
    stim = Stim(rng, 3 * FRAME, phi_ctr=(0, 0))
    evs = events_at(stim, 5, 2)
    fill_events(stim, evs, 0.9, 0)
    for t in range(FRAME + 20):
        await FallingEdge(dut.clk)
        for p in range(NPORT):
            valid, user, last, data = stim.beats[t][p]
            port_signal(dut, p, "tvalid").value = valid
            port_signal(dut, p, "tuser").value = user
            port_signal(dut, p, "tlast").value = last
            port_signal(dut, p, "tdata").value = data
        run, hdr, tag, bx, orbit = stim.ctrl[t]
        dut.ing_run.value = run
        dut.ing_hdr.value = hdr
        dut.ing_tag.value = tag
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.ing_run.value = 0
    dut.ing_hdr.value = 0
    await FallingEdge(dut.clk)
    stim = Stim(rng, 3 * FRAME + 60, phi_ctr=(0, 0))
    evs = events_at(stim, 0, 3)
    fill_events(stim, evs, 0.5, 0)
    model = model_run(stim)
    lanes, evts = await drive_and_check(dut, stim, model)
    assert evts == 3



@cocotb.test()
async def test_lanes_quiet_from_reset(dut):
    """No lane start or lane valid during reset and before the first frame."""
    rng = random.Random(30)
    dut.rst_n.value = 0
    dut.ing_run.value = 0
    dut.ing_hdr.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())

    # link traffic, headers included, while the reset is held
    errors = []
    for cycle in range(12):
        await FallingEdge(dut.clk)
        for p in range(NPORT):
            port_signal(dut, p, "tvalid").value = 1
            port_signal(dut, p, "tuser").value = int(cycle % 4 == 0)
            port_signal(dut, p, "tlast").value = rng.getrandbits(1)
            port_signal(dut, p, "tdata").value = random_object(rng, 0)
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.lane_sof.value):
            errors.append(f"reset cycle {cycle}: lane_sof set")
        for name, *_ in TYPES:
            if getattr(dut, f"lane_{name}_valid").value.to_unsigned():
                errors.append(f"reset cycle {cycle}: lane_{name}_valid set")
        if int(dut.ing_evt_valid.value):
            errors.append(f"reset cycle {cycle}: ing_evt_valid set")
    for e in errors[:25]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} outputs set in reset"

    # stopped traffic after the reset, then the first events
    stim = Stim(rng, 3 * FRAME + 60, phi_ctr=(0, 0))
    for t in range(30):
        for p in range(NPORT):
            stim.beat(t, p, int(t % FRAME == 3), 0, random_object(rng, 0))
    evs = events_at(stim, 30, 2)
    fill_events(stim, evs, 0.6, 0)
    model = model_run(stim)
    assert min(model.sof) > 30, "lanes expected before the first frame"
    lanes, evts = await drive_and_check(dut, stim, model)
    assert lanes > 0 and evts == 2

if __name__ == "__main__":
    sources = tqrun.read_filelist(tqrun.RTL / "tq_ingress.f")
    sources.append(str(tqrun.ROOT / "dv" / "sva" / "tq_ingress_chk.sv"))
    tqrun.run_bench("ingress", "tq_ingress", sources, "tb_ingress", HERE)
