# =============================================================================
# tb_link.py : tq_link unit testbench
# =============================================================================
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from link_model import (NTRK, NHAD, NEM, NMU, link_region)  # noqa: E402

# -----------------------------------------------------------------------------
# Record layouts
# -----------------------------------------------------------------------------
LOC_W = 10
TRK_W = 45
CL_W = 35
CH_W = 50
NE_W = 47
NNE = NHAD + NEM
CFG_W = 497
LATENCY = 26
REGION_CYC = 8

TRK_FIELDS = dict(pt=(0, 14), eta=(14, 10), phi=(24, 10), z0=(34, 10), core=(44, 1))
CL_FIELDS = dict(pt=(0, 14), eta=(14, 10), phi=(24, 10), core=(34, 1))
CH_FIELDS = dict(pt=(0, 14), eta=(14, 10), phi=(24, 10), z0=(34, 10), core=(44, 1),
                 id=(45, 3), valid=(48, 1), vtx=(49, 1))
NE_FIELDS = dict(pt=(0, 14), eta=(14, 10), phi=(24, 10), core=(34, 1), id=(35, 3),
                 valid=(38, 1), weight=(39, 8))
CFG_FIELDS = dict(r_had=(11, 7), r_em=(18, 7), r_mu=(25, 7), em_thr=(46, 14))
CFG_RES_LO = 169
RES_EW = 12
SIGNED = ("eta", "phi", "z0")

GEV = 4


def pack(fields, values):
    word = 0
    for name, (lsb, width) in fields.items():
        word |= (values.get(name, 0) & ((1 << width) - 1)) << lsb
    return word


def unpack(fields, word):
    out = {}
    for name, (lsb, width) in fields.items():
        value = (word >> lsb) & ((1 << width) - 1)
        if name in SIGNED and value >> (width - 1):
            value -= 1 << width
        out[name] = value
    return out


def pack_bus(fields, width, entries, rng):
    """Valid entries as given; invalid ones carry random bits."""
    bus = 0
    valid = 0
    for index, entry in enumerate(entries):
        if entry is None:
            word = rng.getrandbits(width)
        else:
            word = pack(fields, entry)
            valid |= 1 << index
        bus |= word << (index * width)
    return bus, valid


def pack_cfg(cfg, rng):
    word = rng.getrandbits(CFG_W)
    for name, (lsb, width) in CFG_FIELDS.items():
        word &= ~(((1 << width) - 1) << lsb)
        word |= (cfg[name] & ((1 << width) - 1)) << lsb
    for i, value in enumerate(cfg["res"]):
        lsb = CFG_RES_LO + i * RES_EW
        word &= ~(((1 << RES_EW) - 1) << lsb)
        word |= value << lsb
    return word


def default_cfg():
    return dict(r_had=24, r_em=12, r_mu=8, em_thr=8, res=[8 + 10 * i for i in range(16)])


def random_cfg(rng):
    if rng.random() < 0.2:
        r_had, r_em, r_mu = (rng.randrange(128) for _ in range(3))
    else:
        r_had = rng.randrange(37)
        r_em = rng.randrange((72 - r_had) // 3 + 1)
        r_mu = rng.randrange((72 - r_had - 2 * r_em) // 2 + 1)
    if rng.random() < 0.5:
        table = sorted(rng.randrange(1 << RES_EW) for _ in range(16))
    else:
        table = [rng.randrange(400) for _ in range(16)]
    return dict(r_had=r_had, r_em=r_em, r_mu=r_mu,
                em_thr=rng.choice([0, 8, rng.randrange(200), rng.randrange(1 << 14)]),
                res=table)


def obj(pt, eta, phi, z0=0, core=1):
    return dict(pt=pt, eta=eta, phi=phi, z0=z0, core=core)


def pad(entries, size):
    return list(entries) + [None] * (size - len(entries))


def region(trk=(), had=(), em=(), mu=()):
    return dict(trk=pad(trk, NTRK), had=pad(had, NHAD), em=pad(em, NEM), mu=pad(mu, NMU))


# -----------------------------------------------------------------------------
# Random regions
# -----------------------------------------------------------------------------
def random_pt(rng):
    pick = rng.random()
    if pick < 0.05:
        return rng.choice([0, 1, 16383, 16382])
    if pick < 0.6:
        return rng.randrange(1, 200)
    if pick < 0.9:
        return rng.randrange(200, 2000)
    return rng.randrange(2000, 16384)


def clamp_loc(value):
    return max(-(1 << (LOC_W - 1)), min((1 << (LOC_W - 1)) - 1, value))


def random_objects(rng, count, centres, spread, with_z0):
    out = []
    for _ in range(count):
        if rng.random() < 0.1:
            eta, phi = rng.randrange(-512, 512), rng.randrange(-512, 512)
        else:
            ce, cp = rng.choice(centres)
            eta = clamp_loc(ce + rng.randint(-spread, spread))
            phi = clamp_loc(cp + rng.randint(-spread, spread))
        out.append(obj(random_pt(rng), eta, phi,
                       rng.randrange(-512, 512) if with_z0 else 0, rng.getrandbits(1)))
    out.sort(key=lambda o: -o["pt"])
    return out


def random_region(rng, full):
    centres = [(rng.randrange(-360, 360), rng.randrange(-152, 152))
               for _ in range(rng.randint(1, 4))]
    spread = rng.choice([4, 12, 30, 60])

    def count(cap):
        return cap if full else rng.randint(0, cap)

    reg = region(random_objects(rng, count(NTRK), centres, spread, True),
                 random_objects(rng, count(NHAD), centres, spread, False),
                 random_objects(rng, count(NEM), centres, spread, False),
                 random_objects(rng, count(NMU), centres, spread, False))
    if rng.random() < 0.3:
        # pion- and electron-like deposits on existing tracks
        for e in range(NEM):
            t = rng.randrange(NTRK)
            if reg["em"][e] is not None and reg["trk"][t] is not None:
                track = reg["trk"][t]
                reg["em"][e]["eta"] = clamp_loc(track["eta"] + rng.randint(-3, 3))
                reg["em"][e]["phi"] = clamp_loc(track["phi"] + rng.randint(-3, 3))
                reg["em"][e]["pt"] = max(0, min(16383, track["pt"] + rng.randint(-20, 20)))
    return reg


# -----------------------------------------------------------------------------
# Directed regions
# -----------------------------------------------------------------------------
def directed_regions():
    cases = []

    # two hadronic clusters at equal distance, in one pair and across pairs
    cases.append(("equal distance", region(
        trk=[obj(10 * GEV, 0, 0), obj(5 * GEV, 200, 0)],
        had=[obj(40 * GEV, 10, 0), obj(40 * GEV, 0, 10),
             obj(30 * GEV, 200, 6), obj(30 * GEV, 194, 0), obj(30 * GEV, 206, 0)])))

    # track pT above all calorimeter energy nearby
    cases.append(("track above calorimeter", region(
        trk=[obj(50 * GEV, -40, 20)],
        had=[obj(20 * GEV, -35, 22)],
        em=[obj(5 * GEV, -41, 19)])))

    # 30 GeV pion with 10 GeV EM and 20 GeV hadronic, beside a true electron
    cases.append(("pion and electron", region(
        trk=[obj(30 * GEV, 0, 0), obj(25 * GEV, 100, 50)],
        had=[obj(20 * GEV, 5, -5)],
        em=[obj(26 * GEV, 102, 51), obj(10 * GEV, 3, 3)])))

    # 50 GeV photon with a 2 GeV track in its cone, no hadronic cluster
    cases.append(("photon with soft track", region(
        trk=[obj(2 * GEV, 60, -60)],
        em=[obj(50 * GEV, 64, -58)])))

    # 40 GeV electron beside a 30 GeV hadronic cluster
    cases.append(("electron and hadron", region(
        trk=[obj(40 * GEV, -100, 100)],
        had=[obj(30 * GEV, -90, 110)],
        em=[obj(40 * GEV + 3, -101, 100)])))

    # several tracks sharing one EM cluster, first one linked to hadronic
    cases.append(("shared EM merged", region(
        trk=[obj(60, 0, 0), obj(40, 4, 0), obj(20, 0, 4)],
        had=[obj(200, 2, 2)],
        em=[obj(100, 1, 1)])))

    # several tracks sharing one EM cluster, first one without hadronic link
    cases.append(("shared EM photon", region(
        trk=[obj(60, 0, 0), obj(40, 4, 0), obj(20, 0, 4)],
        had=[obj(200, 28, 0)],
        em=[obj(300, 1, 1)])))

    # shared EM cluster whose first track is an electron
    cases.append(("shared EM electron", region(
        trk=[obj(100, 0, 0), obj(40, 4, 0)],
        had=[obj(100, 3, 0)],
        em=[obj(102, 1, 1)])))

    # two muons whose closest track is the same; muon 1 gets nothing
    cases.append(("shared muon track", region(
        trk=[obj(80, 0, 0), obj(60, 50, 50), obj(40, 55, 50)],
        mu=[obj(80, 52, 50), obj(70, 50, 52)])))

    # muon at equal distance from two tracks
    cases.append(("muon tie", region(
        trk=[obj(80, 5, 0), obj(60, -5, 0)],
        mu=[obj(80, 0, 0)])))

    # saturated neutral residual
    cases.append(("saturated residual", region(
        trk=[obj(4, 0, 0)],
        had=[obj(16383, 2, 0), obj(16383, 300, 0)],
        em=[obj(16383, 1, 0)])))

    cases.append(("empty", region()))
    rng = random.Random(11)
    for n in range(3):
        cases.append((f"full {n}", random_region(rng, True)))
    return cases


# Outcome of each directed case with the default configuration, worked by
# hand: (charged (index, ID, pT), neutral (slot, ID, pT)).
HAND = {
    "equal distance": ([(0, 1, 40), (1, 1, 20)],
                       [(0, 4, 120), (1, 4, 160), (2, 4, 100), (3, 4, 120), (4, 4, 120)]),
    "track above calorimeter": ([(0, 1, 200)], []),
    "pion and electron": ([(0, 1, 120), (1, 2, 100)], []),
    "photon with soft track": ([(0, 1, 8)], [(15, 5, 192)]),
    "electron and hadron": ([(0, 2, 160)], [(0, 4, 120)]),
    "shared EM merged": ([(0, 1, 60), (1, 1, 40), (2, 1, 20)], [(0, 4, 180)]),
    "shared EM photon": ([(0, 1, 60), (1, 1, 40), (2, 1, 20)], [(0, 4, 160), (15, 5, 220)]),
    "shared EM electron": ([(0, 2, 100), (1, 1, 40)], [(0, 4, 60)]),
    "shared muon track": ([(0, 1, 80), (1, 3, 60), (2, 1, 40)], []),
    "muon tie": ([(0, 3, 80), (1, 1, 60)], []),
    "saturated residual": ([(0, 1, 4)], [(0, 4, 16383), (1, 4, 16383)]),
    "empty": ([], []),
}


def summary(charged, neutral):
    return ([(i, c["id"], c["pt"]) for i, c in enumerate(charged) if c],
            [(i, n["id"], n["pt"]) for i, n in enumerate(neutral) if n])


# -----------------------------------------------------------------------------
# Driver and scoreboard
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.banks = [default_cfg(), default_cfg()]
        self.pending = []
        self.errors = 0
        self.checked = 0
        self.cycle = 0
        self.seen = {ident: 0 for ident in range(1, 6)}

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 4, unit="ns").start())
        self.dut.rst_n.value = 0
        self.idle()
        self.write_banks()
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def write_banks(self):
        self.dut.cfg_bank0.value = pack_cfg(self.banks[0], self.rng)
        self.dut.cfg_bank1.value = pack_cfg(self.banks[1], self.rng)

    def idle(self):
        dut = self.dut
        dut.link_start.value = 0
        dut.link_region.value = self.rng.randrange(8)
        dut.link_tag.value = self.rng.getrandbits(9)
        dut.rb_trk.value = self.rng.getrandbits(NTRK * TRK_W)
        dut.rb_trk_valid.value = self.rng.getrandbits(NTRK)
        dut.rb_had.value = self.rng.getrandbits(NHAD * CL_W)
        dut.rb_had_valid.value = self.rng.getrandbits(NHAD)
        dut.rb_em.value = self.rng.getrandbits(NEM * CL_W)
        dut.rb_em_valid.value = self.rng.getrandbits(NEM)
        dut.rb_mu.value = self.rng.getrandbits(NMU * CL_W)
        dut.rb_mu_valid.value = self.rng.getrandbits(NMU)

    def issue(self, name, reg, region_index, tag):
        dut = self.dut
        dut.link_start.value = 1
        dut.link_region.value = region_index
        dut.link_tag.value = tag
        for port, key, fields, width in (("rb_trk", "trk", TRK_FIELDS, TRK_W),
                                         ("rb_had", "had", CL_FIELDS, CL_W),
                                         ("rb_em", "em", CL_FIELDS, CL_W),
                                         ("rb_mu", "mu", CL_FIELDS, CL_W)):
            bus, valid = pack_bus(fields, width, reg[key], self.rng)
            getattr(dut, port).value = bus
            getattr(dut, port + "_valid").value = valid
        cfg = self.banks[tag >> 8]
        charged, neutral = link_region(reg["trk"], reg["had"], reg["em"], reg["mu"], cfg)
        for cand in charged + neutral:
            if cand is not None:
                self.seen[cand["id"]] += 1
        self.pending.append(dict(name=name, due=self.cycle + LATENCY, region=region_index,
                                 tag=tag, charged=charged, neutral=neutral))

    def fail(self, message):
        self.errors += 1
        if self.errors <= 20:
            self.dut._log.error(message)

    def check(self):
        dut = self.dut
        valid = int(dut.lk_valid.value)
        due = self.pending and self.pending[0]["due"] == self.cycle
        if not due:
            if valid:
                self.fail(f"cycle {self.cycle}: lk_valid without a region due")
            return
        exp = self.pending.pop(0)
        if not valid:
            self.fail(f"{exp['name']}: lk_valid low on its output cycle")
            return
        self.checked += 1
        if int(dut.lk_region.value) != exp["region"] or int(dut.lk_tag.value) != exp["tag"]:
            self.fail(f"{exp['name']}: region/tag {int(dut.lk_region.value)}/"
                      f"{int(dut.lk_tag.value)}, expected {exp['region']}/{exp['tag']}")
        ch_bus = int(dut.lk_ch.value)
        ne_bus = int(dut.lk_ne.value)
        for t in range(NTRK):
            got = unpack(CH_FIELDS, (ch_bus >> (t * CH_W)) & ((1 << CH_W) - 1))
            model = exp["charged"][t]
            want = {k: 0 for k in CH_FIELDS}
            if model is not None:
                want.update(model)
                want["valid"] = 1
            if got != want:
                self.fail(f"{exp['name']}: charged {t} is {got}, expected {want}")
        for n in range(NNE):
            got = unpack(NE_FIELDS, (ne_bus >> (n * NE_W)) & ((1 << NE_W) - 1))
            model = exp["neutral"][n]
            want = {k: 0 for k in NE_FIELDS}
            if model is not None:
                want.update(model)
                want["valid"] = 1
            if got != want:
                self.fail(f"{exp['name']}: neutral {n} is {got}, expected {want}")

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check()
        self.idle()

    async def run(self, jobs, gap=REGION_CYC):
        """jobs: list of (name, region, region index, tag, bank update or None).
        gap: cycles from one start to the next, or a function giving them."""
        for name, reg, region_index, tag, new_banks in jobs:
            if new_banks is not None:
                self.banks = new_banks
                self.write_banks()
            self.issue(name, reg, region_index, tag)
            for _ in range(gap() if callable(gap) else gap):
                await self.step()
        while self.pending:
            await self.step()
        for _ in range(2 * REGION_CYC):
            await self.step()

    def report(self, expected_count):
        assert self.checked == expected_count, \
            f"{self.checked} regions checked, {expected_count} issued"
        assert self.errors == 0, f"{self.errors} mismatches"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def directed(dut):
    """Directed linking cases, one region every 8 cycles."""
    bench = Bench(dut, random.Random(1))
    await bench.start()
    cases = directed_regions()
    for name, reg in cases:
        if name in HAND:
            got = summary(*link_region(reg["trk"], reg["had"], reg["em"], reg["mu"],
                                       default_cfg()))
            assert got == HAND[name], f"{name}: model gives {got}, worked {HAND[name]}"
    jobs = [(name, reg, n % 6, n & 0xff, None) for n, (name, reg) in enumerate(cases)]
    await bench.run(jobs)
    bench.report(len(jobs))


@cocotb.test()
async def directed_sparse(dut):
    """Directed cases with idle cycles between regions and the second bank."""
    bench = Bench(dut, random.Random(2))
    await bench.start()
    bench.banks[1] = dict(r_had=30, r_em=14, r_mu=10, em_thr=20,
                          res=[16 + 20 * i for i in range(16)])
    bench.write_banks()
    cases = directed_regions()
    jobs = [(name, reg, n % 6, 0x100 | n, None) for n, (name, reg) in enumerate(cases)]
    await bench.run(jobs, gap=3 * REGION_CYC + 5)
    bench.report(len(jobs))


@cocotb.test()
async def random_back_to_back(dut):
    """Random regions every 8 cycles, random epochs and configurations."""
    rng = random.Random(7)
    bench = Bench(dut, rng)
    await bench.start()
    bench.banks = [random_cfg(rng), random_cfg(rng)]
    bench.write_banks()
    banks = bench.banks
    jobs = []
    for n in range(1500):
        phase = n % 100
        new_banks = None
        if phase == 50:
            only = rng.getrandbits(1)
        if 50 <= phase < 60:
            # One epoch alone; once the other has drained, its bank is rewritten.
            epoch = only
            if phase == 55:
                banks = list(banks)
                banks[1 - only] = random_cfg(rng)
                new_banks = banks
        else:
            epoch = rng.getrandbits(1)
        reg = random_region(rng, rng.random() < 0.7)
        jobs.append((f"random {n}", reg, n % 6, (epoch << 8) | (n & 0xff), new_banks))
    await bench.run(jobs)
    bench.report(len(jobs))
    dut._log.info(f"candidates by ID: {bench.seen}")
    for ident, count in bench.seen.items():
        assert count >= 100, f"only {count} candidates of ID {ident}"


@cocotb.test()
async def random_gaps(dut):
    """Random regions with 8 to 12 cycles between starts."""
    rng = random.Random(9)
    bench = Bench(dut, rng)
    await bench.start()
    bench.banks = [random_cfg(rng), random_cfg(rng)]
    bench.write_banks()
    jobs = [(f"gap {n}", random_region(rng, rng.random() < 0.5), n % 6,
             rng.getrandbits(9), None) for n in range(300)]
    await bench.run(jobs, gap=lambda: REGION_CYC + rng.choice([0, 0, 0, 1, 2, 3, 4]))
    bench.report(len(jobs))


@cocotb.test()
async def reset_in_flight(dut):
    """Reset with regions in flight drops them, then linking resumes."""
    rng = random.Random(5)
    bench = Bench(dut, rng)
    await bench.start()
    for n in range(3):
        bench.issue("dropped", random_region(rng, True), n, n)
        for _ in range(REGION_CYC):
            await bench.step()
    bench.pending.clear()
    dut.rst_n.value = 0
    await bench.step()
    dut.rst_n.value = 1
    jobs = [(f"after reset {n}", random_region(rng, True), n % 6, 0x100 | n, None)
            for n in range(6)]
    await bench.run(jobs)
    bench.report(len(jobs))


if __name__ == "__main__":
    here = pathlib.Path(__file__).resolve().parent
    sys.path.insert(0, str(here.parents[1] / "common"))
    import tqrun

    sources = tqrun.read_filelist(tqrun.RTL / "tq_link.f")
    sources.append(here.parents[1] / "sva" / "tq_link_chk.sv")
    tqrun.run_bench("link", "tq_link", sources, "tb_link", here)
