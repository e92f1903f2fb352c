# =============================================================================
# tb_outsort.py : tq_outsort unit testbench
# =============================================================================
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

# -----------------------------------------------------------------------------
# Sizes and layouts
# -----------------------------------------------------------------------------
NCH = 22
NNE = 27
NOUT = 18
NREG = 6
NLANE = 3

CH_W = 50
NE_W = 47
CFG_PHI_CTR = (0, 11)

T_OUT_IN = 117
T_HDR_REQ = 132
LATENCY = 133
FRAME = 48
REGION_CYC = 8
STAT_DELAY = 9

ETA_CTR = (-288, 288)
PHI_OFS = (-160, 0, 160)

ID_CH_HAD, ID_ELECTRON, ID_MUON, ID_NE_HAD, ID_PHOTON = 1, 2, 3, 4, 5


def field(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap(x):
    if x >= 720:
        return x - 1440
    if x < -720:
        return x + 1440
    return x


# -----------------------------------------------------------------------------
# Region records
# -----------------------------------------------------------------------------
def pack_ch(c):
    return (field(c["pt"], 0, 14) | field(c["eta"], 14, 10) | field(c["phi"], 24, 10)
            | field(c["z0"], 34, 10) | field(c["core"], 44, 1) | field(c["id"], 45, 3)
            | field(c["valid"], 48, 1) | field(c["vtx"], 49, 1))


def pack_ne(n):
    return (field(n["pt"], 0, 14) | field(n["eta"], 14, 10) | field(n["phi"], 24, 10)
            | field(n["core"], 34, 1) | field(n["id"], 35, 3) | field(n["valid"], 38, 1)
            | field(n["weight"], 39, 8))


def pack_bus(records, pack, width):
    bus = 0
    for i, rec in enumerate(records):
        bus |= pack(rec) << (i * width)
    return bus


def random_position(rng, core):
    if core:
        return rng.randrange(-288, 288), rng.randrange(-80, 80)
    while True:
        eta, phi = rng.randrange(-360, 360), rng.randrange(-152, 152)
        if not (-288 <= eta < 288 and -80 <= phi < 80):
            return eta, phi


def random_pt(rng, pool):
    roll = rng.random()
    if roll < 0.4:
        return rng.choice(pool)
    if roll < 0.45:
        return 0x3FFF
    return rng.randrange(0, 1 << 14) if rng.random() < 0.3 else rng.randrange(0, 400)


def random_region(rng, fill):
    """Charged and neutral records; fill sets how many entries are valid."""
    pool = [rng.randrange(1, 300) for _ in range(4)]
    chs = []
    for _ in range(NCH):
        valid = int(rng.random() < fill)
        core = int(rng.random() < 0.8)
        eta, phi = random_position(rng, core)
        rec = dict(valid=valid, core=core, pt=random_pt(rng, pool), eta=eta, phi=phi,
                   z0=rng.randrange(-512, 512), id=rng.choice([ID_CH_HAD, ID_ELECTRON, ID_MUON]),
                   vtx=rng.randrange(2))
        if not valid and rng.random() < 0.5:
            rec = dict(valid=0, core=0, pt=0, eta=0, phi=0, z0=0, id=0, vtx=0)
        chs.append(rec)
    nes = []
    for k in range(NNE):
        valid = int(rng.random() < fill)
        core = int(rng.random() < 0.8)
        eta, phi = random_position(rng, core)
        pt = 0 if rng.random() < 0.15 else random_pt(rng, pool)
        rec = dict(valid=valid, core=core, pt=pt, eta=eta, phi=phi,
                   id=ID_NE_HAD if k < 15 else ID_PHOTON, weight=rng.randrange(256))
        if not valid and rng.random() < 0.5:
            rec = dict(valid=0, core=0, pt=0, eta=0, phi=0, id=0, weight=0)
        nes.append(rec)
    return chs, nes


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------
def candidate_word(rec, charged, region, sector_phi):
    i, j = divmod(region, 3)
    eta = rec["eta"] + ETA_CTR[i]
    phi = wrap(rec["phi"] + PHI_OFS[j] + sector_phi)
    if charged:
        weight = 255 if rec["vtx"] else 0
        vtx, z0 = rec["vtx"], rec["z0"]
    else:
        weight, vtx, z0 = rec["weight"], 0, 0
    return (field(rec["pt"], 0, 14) | field(eta, 14, 12) | field(phi, 26, 11)
            | field(rec["id"], 37, 3) | field(weight, 40, 8) | field(vtx, 48, 1)
            | field(z0, 49, 10))


def region_model(chs, nes, region, sector_phi):
    """Slot words in rank order and the truncation count."""
    cands = []
    for g, c in enumerate(chs):
        if c["valid"] and c["core"]:
            cands.append((c["pt"], g, c, True))
    for k, n in enumerate(nes):
        if n["valid"] and n["core"] and n["pt"] > 0:
            cands.append((n["pt"], NCH + k, n, False))
    cands.sort(key=lambda x: (-x[0], x[1]))
    words = [candidate_word(rec, charged, region, sector_phi)
             for _, _, rec, charged in cands[:NOUT]]
    words += [0] * (NOUT - len(words))
    return words, max(0, len(cands) - NOUT)


def frame_model(header, slot_words):
    """Per beat: (tvalid, tdata per stream, tlast, tuser)."""
    beats = []
    for b in range(FRAME):
        if b == 0:
            beats.append(((1, 1, 1), (header,) * 3, 0, 1))
            continue
        r, p = divmod(b - 1, REGION_CYC)
        if b == FRAME - 1 or p >= 6:
            beats.append(((0, 0, 0), (0, 0, 0), 0, 0))
            continue
        words = tuple(slot_words[r][3 * p + s] for s in range(NLANE))
        beats.append(((1, 1, 1), words, int(b == 46), 0))
    return beats


# -----------------------------------------------------------------------------
# Stimulus and checking
# -----------------------------------------------------------------------------
def cfg_word(rng, sector_phi):
    word = rng.getrandbits(497)
    word &= ~(((1 << CFG_PHI_CTR[1]) - 1) << CFG_PHI_CTR[0])
    return word | field(sector_phi, *CFG_PHI_CTR)


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.drive = {}
        self.expect = {}
        self.stats = []
        self.stat_expect = {}

    def schedule_event(self, cycle0, tag, header, regions, sector_phi):
        """Queue one event whose input header is on cycle0."""
        slot_words = []
        for r in range(NREG):
            chs, nes = regions[r]
            words, trunc = region_model(chs, nes, r, sector_phi)
            slot_words.append(words)
            start = cycle0 + T_OUT_IN + REGION_CYC * r
            self.drive.setdefault(start, {})["start"] = (
                r, tag, pack_bus(chs, pack_ch, CH_W), pack_bus(nes, pack_ne, NE_W))
            self.stat_expect[start + STAT_DELAY] = trunc
        self.drive.setdefault(cycle0 + T_HDR_REQ, {})["hdr"] = header
        for b, beat in enumerate(frame_model(header, slot_words)):
            self.expect[cycle0 + LATENCY + b] = beat

    def apply(self, cycle):
        dut = self.dut
        act = self.drive.get(cycle, {})
        if "start" in act:
            region, tag, ch, ne = act["start"]
            dut.out_start.value = 1
            dut.out_region.value = region
            dut.out_tag.value = tag
            dut.pp_ch.value = ch
            dut.pp_ne.value = ne
        else:
            dut.out_start.value = 0
            dut.out_region.value = self.rng.randrange(8)
            dut.out_tag.value = self.rng.randrange(512)
            dut.pp_ch.value = self.rng.getrandbits(NCH * CH_W)
            dut.pp_ne.value = self.rng.getrandbits(NNE * NE_W)
        if "hdr" in act:
            dut.out_hdr_valid.value = 1
            dut.out_hdr_word.value = act["hdr"]
        else:
            dut.out_hdr_valid.value = 0
            dut.out_hdr_word.value = self.rng.getrandbits(64)

    def check(self, cycle, errors):
        dut = self.dut
        streams = [(dut.m_pf0_tvalid, dut.m_pf0_tdata, dut.m_pf0_tlast, dut.m_pf0_tuser),
                   (dut.m_pf1_tvalid, dut.m_pf1_tdata, dut.m_pf1_tlast, dut.m_pf1_tuser),
                   (dut.m_pf2_tvalid, dut.m_pf2_tdata, dut.m_pf2_tlast, dut.m_pf2_tuser)]
        valid, data, last, user = self.expect.get(cycle, ((0, 0, 0), (0, 0, 0), 0, 0))
        for s, (tvalid, tdata, tlast, tuser) in enumerate(streams):
            got = (int(tvalid.value), int(tdata.value), int(tlast.value), int(tuser.value))
            want = (valid[s], data[s], last, user)
            if got != want:
                errors.append(f"cycle {cycle} stream {s}: got {got[0]} {got[1]:016x} "
                              f"{got[2]} {got[3]}, expected {want[0]} {want[1]:016x} "
                              f"{want[2]} {want[3]}")
        stat = int(dut.out_stat_valid.value)
        if stat:
            trunc = int(dut.out_stat_trunc.value)
            if cycle not in self.stat_expect:
                errors.append(f"cycle {cycle}: unexpected out_stat_valid")
            elif self.stat_expect[cycle] != trunc:
                errors.append(f"cycle {cycle}: out_stat_trunc {trunc}, "
                              f"expected {self.stat_expect[cycle]}")
            self.stats.append(cycle)
        elif cycle in self.stat_expect:
            errors.append(f"cycle {cycle}: out_stat_valid missing")

    async def run(self, first, last, reset_cycles=()):
        errors = []
        dut = self.dut
        for cycle in range(first, last):
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0 if cycle in reset_cycles else 1
            self.apply(cycle)
            self.check(cycle, errors)
        return errors


async def setup(dut, seed):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
    bank0_phi, bank1_phi = 700, -650
    dut.cfg_bank0.value = cfg_word(rng, bank0_phi)
    dut.cfg_bank1.value = cfg_word(rng, bank1_phi)
    dut.rst_n.value = 0
    dut.out_start.value = 0
    dut.out_hdr_valid.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    return rng, (bank0_phi, bank1_phi)


def report(dut, errors):
    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def back_to_back_events(dut):
    """Six regions every 8 cycles, events every 48 cycles, both epochs."""
    rng, phis = await setup(dut, 11)
    bench = Bench(dut, rng)
    nevents = 8
    base = -T_OUT_IN + 4
    truncated = 0
    for e in range(nevents):
        epoch = (e // 3) & 1
        tag = (e & 0xFF) | (epoch << 8)
        fill = [0.95, 0.7, 0.3, 0.0, 1.0, 0.5, 0.9, 0.8][e]
        regions = [random_region(rng, fill) for _ in range(NREG)]
        header = rng.getrandbits(64)
        bench.schedule_event(base + FRAME * e, tag, header, regions, phis[epoch])
        truncated += sum(region_model(c, n, r, 0)[1] for r, (c, n) in enumerate(regions))
    assert truncated > 0, "stimulus made no truncated region"
    end = base + FRAME * nevents + LATENCY + FRAME + 10
    errors = await bench.run(0, end)
    assert len(bench.stats) == NREG * nevents
    report(dut, errors)


@cocotb.test()
async def ties_and_wrap(dut):
    """Equal pT across charged and neutral, zero-pT neutrals, phi wrap edges."""
    rng, phis = await setup(dut, 12)
    bench = Bench(dut, rng)
    base = -T_OUT_IN + 2
    for e in range(2):
        regions = []
        for r in range(NREG):
            chs, nes = random_region(rng, 1.0)
            for c in chs:
                c.update(valid=1, core=1, pt=rng.choice([5, 9, 9, 40]))
            for k, n in enumerate(nes):
                n.update(valid=1, core=1, pt=rng.choice([0, 5, 9, 40]))
            # region corners, so every centre and both wrap directions are hit
            chs[0].update(eta=-288, phi=-80)
            chs[1].update(eta=287, phi=79)
            nes[0].update(eta=-288, phi=79, pt=9)
            nes[1].update(eta=287, phi=-80, pt=40)
            # phi landing exactly on both sides of +pi or -pi
            if r % 3 == 1:
                edge = 720 - phis[e]
                edges = [x for x in (edge - 1, edge, edge - 1440, edge - 1441) if -80 <= x < 80]
                for k, x in enumerate(edges):
                    chs[2 + k].update(phi=x, pt=1000 - k)
            regions.append((chs, nes))
        bench.schedule_event(base + FRAME * e, e | (e << 8), rng.getrandbits(64), regions,
                             phis[e])
    errors = await bench.run(0, base + 2 * FRAME + LATENCY + FRAME + 10)
    report(dut, errors)


@cocotb.test()
async def no_header_no_frame(dut):
    """Regions without a header request leave every stream idle."""
    rng, phis = await setup(dut, 13)
    bench = Bench(dut, rng)
    base = -T_OUT_IN + 2
    regions = [random_region(rng, 0.9) for _ in range(NREG)]
    bench.schedule_event(base, 0, 0, regions, phis[0])
    del bench.drive[base + T_HDR_REQ]["hdr"]
    bench.expect.clear()
    errors = await bench.run(0, base + LATENCY + 2 * FRAME)
    report(dut, errors)


@cocotb.test()
async def reset_mid_frame(dut):
    """A reset inside a frame idles the streams until the next header."""
    rng, phis = await setup(dut, 14)
    bench = Bench(dut, rng)
    base = -T_OUT_IN + 2
    for e in range(4):
        regions = [random_region(rng, 0.9) for _ in range(NREG)]
        bench.schedule_event(base + FRAME * e, e, rng.getrandbits(64), regions, phis[0])
    # Reset on beats 20 to 22 of event 1. Its remaining beats and the regions
    # in flight are lost, and events 2 and 3 run normally afterwards.
    hit = base + FRAME + LATENCY + 20
    resets = range(hit, hit + 3)
    for cycle in range(hit + 1, base + 2 * FRAME + LATENCY):
        bench.expect.pop(cycle, None)
    for cycle in range(hit + 1, hit + 4 + STAT_DELAY):
        bench.stat_expect.pop(cycle, None)
    errors = await bench.run(0, base + 4 * FRAME + LATENCY + FRAME + 4, resets)
    report(dut, errors)


if __name__ == "__main__":
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "common"))
    import tqrun

    here = pathlib.Path(__file__).resolve().parent
    sources = tqrun.read_filelist(tqrun.RTL / "tq_outsort.f")
    sva = here.parents[1] / "sva" / "tq_outsort_chk.sv"
    tqrun.run_bench("outsort", "tq_outsort", sources + [sva], "tb_outsort", here)
