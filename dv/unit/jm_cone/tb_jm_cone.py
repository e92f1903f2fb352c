# =============================================================================
# tb_jm_cone.py : tq_jm_cone unit testbench
# =============================================================================
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# -----------------------------------------------------------------------------
# Layouts and schedule
# -----------------------------------------------------------------------------
NREG = 6
CAND_W = 38
JET_W = 48
PT_MAX = (1 << 14) - 1
JPT_MAX = 0xFFFF
R_MAX = 127

CFG_SEED_THR = (0, 14)
CFG_CONE_R = (14, 7)
CFG_JET_THR = (21, 16)
CFG_ETA_MAX = (37, 12)
CFG_ORBIT_LEN = (49, 10)

FRAME = 48
T_LOAD = 49
T_RANK = 144


def field(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def unfield(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Reference seeded cones
# -----------------------------------------------------------------------------
class Slot:
    __slots__ = ("pt", "eta", "phi", "use")

    def __init__(self, pt=0, eta=0, phi=0, use=0):
        self.pt, self.eta, self.phi, self.use = pt, eta, phi, use

    def word(self):
        return (field(self.pt, 0, 14) | field(self.eta, 14, 12) | field(self.phi, 26, 11)
                | field(self.use, 37, 1))


def wrap(x):
    return ((x + 720) % 1440) - 720


def dr2(a, b):
    deta = min(abs(a.eta - b.eta), 128)
    dphi = min(abs(wrap(a.phi - b.phi)), 128)
    return deta * deta + dphi * dphi


def find_jets(slots, seed_thr, cone_r, njet):
    """Jets in iteration order (None where a jet does not exist) and the truncation flag."""
    claimed = [False] * len(slots)
    jets = []
    for _ in range(njet):
        open_slots = [i for i, s in enumerate(slots) if s.use and not claimed[i]]
        if not open_slots:
            jets.append(None)
            continue
        seed = max(open_slots, key=lambda i: (slots[i].pt, -i))
        if slots[seed].pt < seed_thr:
            jets.append(None)
            continue
        members = [i for i in open_slots if dr2(slots[i], slots[seed]) <= cone_r * cone_r]
        for i in members:
            claimed[i] = True
        total = sum(slots[i].pt for i in members)
        jets.append(dict(pt=min(total, JPT_MAX), sat=int(total > JPT_MAX), eta=slots[seed].eta,
                         phi=slots[seed].phi, nconst=len(members), valid=1))
    trunc = int(any(s.use and not claimed[i] and s.pt >= seed_thr for i, s in enumerate(slots)))
    return jets, trunc


def decode_jet(word):
    return dict(pt=unfield(word, 0, 16), eta=signed(unfield(word, 16, 12), 12),
                phi=signed(unfield(word, 28, 11), 11), nconst=unfield(word, 39, 7),
                valid=unfield(word, 46, 1), sat=unfield(word, 47, 1))


NO_JET = dict(pt=0, eta=0, phi=0, nconst=0, valid=0, sat=0)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def cfg_word(rng, seed_thr, cone_r):
    return (field(seed_thr, *CFG_SEED_THR) | field(cone_r, *CFG_CONE_R)
            | field(rng.getrandbits(16), *CFG_JET_THR) | field(rng.getrandbits(12), *CFG_ETA_MAX)
            | field(rng.getrandbits(10), *CFG_ORBIT_LEN))


def junk_slot(rng):
    """A slot that does not contribute but holds stray fields."""
    if rng.random() < 0.5:
        return Slot()
    return Slot(rng.randrange(PT_MAX + 1), rng.randrange(-2048, 2048), rng.randrange(-1024, 1024),
                0)


def random_phi(rng):
    # tq_pfc sends [-720, 719]; other sources may send any 11-bit value
    if rng.random() < 0.1:
        return rng.randrange(-1024, 1024)
    return rng.randrange(-720, 720)


def random_event(rng, ncand, fill, njets=4, spread=60, eta_span=550):
    """Hard jets over soft pile-up, and stray non-contributing slots."""
    centres = [(rng.randrange(-eta_span, eta_span + 1), random_phi(rng), rng.randrange(40, 3000))
               for _ in range(njets)]
    slots = []
    for _ in range(ncand):
        if rng.random() >= fill:
            slots.append(junk_slot(rng))
            continue
        roll = rng.random()
        if centres and roll < 0.35:
            eta0, phi0, scale = rng.choice(centres)
            eta = max(-2048, min(2047, eta0 + rng.randrange(-spread, spread + 1)))
            phi = signed(phi0 + rng.randrange(-spread, spread + 1), 11)
            pt = max(1, min(PT_MAX, int(rng.expovariate(1.0 / scale))))
        elif roll < 0.4:
            eta, phi, pt = rng.randrange(-2048, 2048), random_phi(rng), rng.randrange(1, PT_MAX + 1)
        else:
            eta, phi = rng.randrange(-eta_span, eta_span + 1), random_phi(rng)
            pt = rng.randrange(1, 60)
        slots.append(Slot(pt, eta, phi, 1))
    return slots


def bank_word(slots):
    word = 0
    for i, s in enumerate(slots):
        word |= s.word() << (i * CAND_W)
    return word


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.ncand = len(dut.fill_bank) // CAND_W
        self.njet = len(dut.cone_jets) // JET_W
        self.nrank = self.ncand // NREG
        self.loads = {}
        self.ranks = {}
        self.banks = {}
        self.checked = 0
        self.jets_found = 0
        self.truncated = 0
        self.saturated = 0

    def set_banks(self, cycle, bank0, bank1):
        """Configuration banks seen from this cycle on."""
        self.banks[cycle] = (bank0, bank1)

    def schedule(self, cycle0, event, epoch, slots, seed_thr, cone_r, rank=True):
        """One event whose input header is on cycle0; its bank of epoch must hold these items."""
        assert len(slots) == self.ncand
        self.loads[cycle0 + T_LOAD] = (event & 1, (epoch << 8) | (event & 0xFF), bank_word(slots))
        jets, trunc = find_jets(slots, seed_thr, cone_r, self.njet)
        if rank:
            self.ranks[cycle0 + T_RANK] = (event & 1, event, jets, trunc)
        return jets, trunc

    def apply(self, cycle):
        dut = self.dut
        if cycle in self.banks:
            dut.cfg_bank0.value, dut.cfg_bank1.value = self.banks[cycle]
        if cycle in self.loads:
            sel, tag, word = self.loads[cycle]
            dut.cone_load.value = 1
            dut.cone_load_sel.value = sel
            dut.cone_load_tag.value = tag
            dut.fill_bank.value = word
        else:
            # the fill bank takes the next event's beats between loads
            dut.cone_load.value = 0
            dut.cone_load_sel.value = self.rng.randrange(2)
            dut.cone_load_tag.value = self.rng.randrange(512)
            dut.fill_bank.value = self.rng.getrandbits(self.ncand * CAND_W)
        if cycle in self.ranks:
            dut.os_rank.value = 1
            dut.os_rank_sel.value = self.ranks[cycle][0]
        else:
            dut.os_rank.value = 0
            dut.os_rank_sel.value = self.rng.randrange(2)

    def check(self, cycle, errors):
        if cycle not in self.ranks:
            return
        _, event, jets, trunc = self.ranks[cycle]
        word = int(self.dut.cone_jets.value)
        got_trunc = int(self.dut.cone_trunc.value)
        self.checked += 1
        self.truncated += trunc
        for t in range(self.njet):
            got = decode_jet(unfield(word, t * JET_W, JET_W))
            want = jets[t] if jets[t] is not None else NO_JET
            self.jets_found += want["valid"]
            self.saturated += want["sat"]
            if got != want:
                errors.append(f"event {event} jet {t}: got {got}, expected {want}")
        if got_trunc != trunc:
            errors.append(f"event {event}: cone_trunc {got_trunc}, expected {trunc}")

    async def run(self, first, last, reset_cycles=()):
        errors = []
        dut = self.dut
        for cycle in range(first, last):
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0 if cycle in reset_cycles else 1
            self.apply(cycle)
            await ReadOnly()
            self.check(cycle, errors)
        return errors

    def expect_all_ranked(self):
        assert self.checked == len(self.ranks), \
            f"{self.checked} of {len(self.ranks)} events checked"


async def setup(dut, seed):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
    dut.rst_n.value = 0
    dut.cone_load.value = 0
    dut.os_rank.value = 0
    dut.cone_load_sel.value = 0
    dut.os_rank_sel.value = 0
    dut.cone_load_tag.value = 0
    dut.fill_bank.value = 0
    dut.cfg_bank0.value = 0
    dut.cfg_bank1.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    return rng, Bench(dut, rng)


def report(dut, bench, errors):
    for line in errors[:20]:
        dut._log.error(line)
    dut._log.info(f"{bench.checked} events, {bench.jets_found} jets, {bench.truncated} truncated, "
                  f"{bench.saturated} saturated jets")
    bench.expect_all_ranked()
    assert not errors, f"{len(errors)} mismatches"


def end_cycle(base, nevents):
    return base + FRAME * (nevents - 1) + T_RANK + 4


async def run_single(dut, seed, seed_thr, cone_r, build, epoch=0):
    """One event from build(rng, bench), with both banks set to the same items."""
    rng, bench = await setup(dut, seed)
    word = cfg_word(rng, seed_thr, cone_r)
    bench.set_banks(0, word if epoch == 0 else cfg_word(rng, 7, 3), word)
    slots = build(rng, bench)
    jets, trunc = bench.schedule(0, rng.randrange(256), epoch, slots, seed_thr, cone_r)
    errors = await bench.run(0, end_cycle(0, 1))
    report(dut, bench, errors)
    return jets, trunc


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_events(dut):
    """Physics-like events back to back, both epochs with different items."""
    rng, bench = await setup(dut, 101)
    items = [(rng.randrange(5, 80), rng.randrange(20, 128)) for _ in range(2)]
    bench.set_banks(0, cfg_word(rng, *items[0]), cfg_word(rng, *items[1]))
    nevents = 24
    first_event = rng.randrange(256)
    for e in range(nevents):
        epoch = rng.randrange(2)
        fill = rng.choice([0.2, 0.5, 0.8, 1.0])
        slots = random_event(rng, bench.ncand, fill, njets=rng.randrange(0, 8))
        bench.schedule(FRAME * e, first_event + e, epoch, slots, *items[epoch])
    errors = await bench.run(0, end_cycle(0, nevents))
    report(dut, bench, errors)
    assert bench.jets_found > nevents, "stimulus made few jets"


@cocotb.test()
async def random_items(dut):
    """Random SEED_THR and CONE_R per bank, including 0 and the largest radius."""
    rng, bench = await setup(dut, 102)
    nevents = 16
    # The bank of an epoch changes only while no event of that epoch is in flight,
    # which holds here because each epoch is used by four events in a row.
    for group in range(nevents // 4):
        epoch = group & 1
        seed_thr = rng.choice([0, 1, rng.randrange(2, 200), rng.randrange(200, PT_MAX + 1)])
        cone_r = rng.choice([0, 1, R_MAX, rng.randrange(2, R_MAX)])
        cycle = FRAME * 4 * group
        words = list(bench.banks.get(cycle - FRAME * 4, (0, 0))) if group else [0, 0]
        words[epoch] = cfg_word(rng, seed_thr, cone_r)
        bench.set_banks(cycle, *words)
        for k in range(4):
            slots = random_event(rng, bench.ncand, rng.choice([0.5, 1.0]), njets=5, spread=130)
            bench.schedule(cycle + FRAME * k, 4 * group + k, epoch, slots, seed_thr, cone_r)
    errors = await bench.run(0, end_cycle(0, nevents))
    report(dut, bench, errors)


@cocotb.test()
async def empty_event(dut):
    """No contributing slot gives no jet and no truncation, whatever the other fields hold."""
    def build(rng, bench):
        return [junk_slot(rng) for _ in range(bench.ncand)]

    jets, trunc = await run_single(dut, 103, 0, 92, build)
    assert all(j is None for j in jets) and not trunc


@cocotb.test()
async def all_slots_filled(dut):
    """Every slot contributes."""
    def build(rng, bench):
        return [Slot(rng.randrange(1, PT_MAX + 1), rng.randrange(-550, 551), random_phi(rng), 1)
                for _ in range(bench.ncand)]

    jets, trunc = await run_single(dut, 104, 20, 92, build)
    assert all(j is not None for j in jets)


@cocotb.test()
async def more_seeds_than_jets(dut):
    """Separated seeds above threshold: one more than NJET truncates, exactly NJET does not."""
    rng, bench = await setup(dut, 105)
    seed_thr, cone_r = 20, 40
    bench.set_banks(0, cfg_word(rng, seed_thr, cone_r), cfg_word(rng, seed_thr, cone_r))
    results = []
    for e, extra in enumerate([1, 0, 5]):
        slots = [junk_slot(rng) for _ in range(bench.ncand)]
        count = min(bench.njet + extra, bench.ncand)
        places = rng.sample(range(bench.ncand), count)
        for k, i in enumerate(places):
            slots[i] = Slot(rng.randrange(seed_thr, 500), -500 + 90 * (k % 12),
                            -700 + 300 * (k // 12), 1)
        results.append(bench.schedule(FRAME * e, e, 0, slots, seed_thr, cone_r))
    errors = await bench.run(0, end_cycle(0, 3))
    report(dut, bench, errors)
    assert [r[1] for r in results] == [int(bench.ncand > bench.njet), 0,
                                       int(bench.ncand > bench.njet)]


@cocotb.test()
async def equal_pt_seeds(dut):
    """Seeds of equal pT are taken lowest index first."""
    def build(rng, bench):
        slots = [junk_slot(rng) for _ in range(bench.ncand)]
        for i in rng.sample(range(bench.ncand), min(bench.ncand, 3 * bench.njet)):
            slots[i] = Slot(rng.choice([100, 100, 100, 40]), rng.randrange(-550, 551),
                            random_phi(rng), 1)
        return slots

    await run_single(dut, 106, 30, 50, build)


@cocotb.test()
async def cone_edge(dut):
    """Members exactly at dr2 == R*R join, one step further out do not."""
    def build(rng, bench):
        # R = 5: (3, 4) and (5, 0) are on the edge, (4, 4) and (5, 1) outside
        offsets = [(3, 4), (-4, 3), (0, -5), (5, 0), (4, 4), (5, 1), (-3, -4), (0, 6)]
        slots = [junk_slot(rng) for _ in range(bench.ncand)]
        slots[bench.ncand - 1] = Slot(1000, 10, 700, 1)
        for k, (deta, dphi) in enumerate(offsets[:bench.ncand - 1]):
            slots[k] = Slot(50 + k, 10 + deta, wrap(700 + dphi), 1)
        return slots

    jets, _ = await run_single(dut, 107, 20, 5, build)
    assert jets[0]["nconst"] == 6, "stimulus missed the cone edge"


@cocotb.test()
async def largest_radius_edge(dut):
    """R = 127: a member at delta 127 joins, one at the 128 clamp does not."""
    def build(rng, bench):
        slots = [junk_slot(rng) for _ in range(bench.ncand)]
        slots[0] = Slot(5000, 0, 0, 1)
        places = [(127, 0), (0, -127), (128, 0), (0, 128), (2047, 0), (-2048, 0), (0, 720),
                  (90, 89), (90, 90)]
        for k, (eta, phi) in enumerate(places[:bench.ncand - 1]):
            slots[k + 1] = Slot(10 + k, eta, phi, 1)
        return slots

    await run_single(dut, 108, 1, R_MAX, build)


@cocotb.test()
async def seed_threshold_edge(dut):
    """The highest open pT one below SEED_THR makes no jet; at SEED_THR it makes one."""
    rng, bench = await setup(dut, 109)
    seed_thr, cone_r = 300, 30
    bench.set_banks(0, cfg_word(rng, seed_thr, cone_r), cfg_word(rng, seed_thr, cone_r))
    results = []
    for e, top in enumerate([seed_thr - 1, seed_thr]):
        slots = [Slot(rng.randrange(1, top), rng.randrange(-550, 551), random_phi(rng), 1)
                 if rng.random() < 0.5 else junk_slot(rng) for _ in range(bench.ncand)]
        slots[rng.randrange(bench.ncand)] = Slot(top, 100, -100, 1)
        results.append(bench.schedule(FRAME * e, e, 0, slots, seed_thr, cone_r))
    errors = await bench.run(0, end_cycle(0, 2))
    report(dut, bench, errors)
    assert results[0][0][0] is None and results[1][0][0] is not None


@cocotb.test()
async def phi_wrap(dut):
    """Cones across +-720, and phi fields outside [-720, 719] taken modulo 1440."""
    def build(rng, bench):
        slots = [junk_slot(rng) for _ in range(bench.ncand)]
        places = [(0, 715, 900), (3, -718, 40), (-2, 719, 30), (5, -720, 20), (1, 1000, 600),
                  (0, -440, 35), (2, -1000, 500), (-1, 440, 25), (0, 650, 15), (0, -650, 15)]
        for k, (eta, phi, pt) in enumerate(places[:bench.ncand]):
            slots[k] = Slot(pt, eta, phi, 1)
        return slots

    jets, _ = await run_single(dut, 110, 10, 80, build)
    assert jets[0]["nconst"] >= 3


@cocotb.test()
async def zero_threshold_one_candidate(dut):
    """SEED_THR = 0 and one candidate: one jet, claimed and empty slots seed nothing."""
    def build(rng, bench):
        slots = [junk_slot(rng) for _ in range(bench.ncand)]
        slots[rng.randrange(bench.ncand)] = Slot(7, -33, 250, 1)
        return slots

    jets, trunc = await run_single(dut, 111, 0, 92, build, epoch=1)
    assert jets[0] is not None and all(j is None for j in jets[1:]) and not trunc


@cocotb.test()
async def saturation(dut):
    """Five full-scale constituents saturate the jet pT; four do not; every slot at full scale."""
    rng, bench = await setup(dut, 112)
    bench.set_banks(0, cfg_word(rng, 20, 92), cfg_word(rng, 20, 92))
    counts = [5, 4, 9, bench.ncand]
    results = []
    for e, count in enumerate(counts):
        slots = [junk_slot(rng) for _ in range(bench.ncand)]
        for k, i in enumerate(rng.sample(range(bench.ncand), min(count, bench.ncand))):
            slots[i] = Slot(PT_MAX, 200 + (k % 10), -300 + (k // 10), 1)
        results.append(bench.schedule(FRAME * e, e, 0, slots, 20, 92))
    errors = await bench.run(0, end_cycle(0, len(counts)))
    report(dut, bench, errors)
    assert [r[0][0]["sat"] for r in results] == [1, 0, 1, 1]
    assert results[3][0][0]["nconst"] == bench.ncand


@cocotb.test()
async def back_to_back_full(dut):
    """Full occupancy every 48 cycles with NJET jets and another seed, engines alternating."""
    rng, bench = await setup(dut, 113)
    seed_thr, cone_r = 20, 92
    bench.set_banks(0, cfg_word(rng, seed_thr, cone_r), cfg_word(rng, seed_thr, cone_r))
    nevents = 14
    for e in range(nevents):
        slots = random_event(rng, bench.ncand, 1.0, njets=bench.njet + 1, spread=40, eta_span=2000)
        bench.schedule(FRAME * e, e + 200, 0, slots, seed_thr, cone_r)
    errors = await bench.run(0, end_cycle(0, nevents))
    report(dut, bench, errors)
    assert bench.truncated > 0


@cocotb.test()
async def epoch_switch(dut):
    """A new bank takes effect at an event boundary while the old epoch's events finish."""
    rng, bench = await setup(dut, 114)
    old, new = (25, 60), (150, 20)
    old_word, new_word = cfg_word(rng, *old), cfg_word(rng, *new)
    bench.set_banks(0, old_word, cfg_word(rng, 1, 1))
    # Bank 1 is written before event 3 starts and bank 0 after event 2's rank.
    bench.set_banks(FRAME * 3 + 1, old_word, new_word)
    bench.set_banks(FRAME * 2 + T_RANK + 1, cfg_word(rng, 3, 127), new_word)
    nevents = 7
    for e in range(nevents):
        epoch, items = (0, old) if e < 3 else (1, new)
        slots = random_event(rng, bench.ncand, 0.8, njets=6, spread=70)
        bench.schedule(FRAME * e, e, epoch, slots, *items)
    errors = await bench.run(0, end_cycle(0, nevents))
    report(dut, bench, errors)


@cocotb.test()
async def reset_mid_event(dut):
    """A reset during the iterations drops the events in flight; later events are exact."""
    rng, bench = await setup(dut, 115)
    seed_thr, cone_r = 20, 92
    bench.set_banks(0, cfg_word(rng, seed_thr, cone_r), cfg_word(rng, seed_thr, cone_r))
    hit = FRAME + T_LOAD + 30
    resets = range(hit, hit + 3)
    # Events 0 and 1 are in the engines at the reset and are not ranked.  The
    # next load lands on the first cycle after the reset ends.
    restart = hit + 3 - T_LOAD
    plan = [(0, False), (FRAME, False)] + [(restart + FRAME * k, True) for k in range(4)]
    for e, (cycle0, ranked) in enumerate(plan):
        slots = random_event(rng, bench.ncand, 0.9, njets=6)
        bench.schedule(cycle0, e, 0, slots, seed_thr, cone_r, rank=ranked)
    errors = await bench.run(0, end_cycle(restart, 4), resets)
    report(dut, bench, errors)
    assert bench.checked == 4


if __name__ == "__main__":
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "common"))
    import tqrun

    here = pathlib.Path(__file__).resolve().parent
    sources = tqrun.read_filelist(tqrun.RTL / "tq_jm_cone.f")
    sva = here.parents[1] / "sva" / "tq_jm_cone_chk.sv"
    # full size, then the reduced layout size
    tqrun.run_bench("jm_cone", "tq_jm_cone", sources + [sva], "tb_jm_cone", here)
    tqrun.run_bench("jm_cone_reduced", "tq_jm_cone", sources + [sva], "tb_jm_cone", here,
                    extra_args=["-DTQJ_NRANK=6", "-DTQJ_NJET=4"])
