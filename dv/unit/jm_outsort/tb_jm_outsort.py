# =============================================================================
# tb_jm_outsort.py : tq_jm_outsort unit testbench
# =============================================================================
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

# -----------------------------------------------------------------------------
# Schedule and layouts
# -----------------------------------------------------------------------------
FRAME = 48
T_RANK = 144
LATENCY = 150
OUT_BEATS = 15
JET_BEATS = 12

JET_W = 48
METR_W = 76
HINFO_W = 51
CFG_W = 59
CFG_JET_THR = (21, 16)


def field(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# Event records
# -----------------------------------------------------------------------------
def pack_jet(jet):
    return (field(jet["pt"], 0, 16) | field(jet["eta"], 16, 12) | field(jet["phi"], 28, 11)
            | field(jet["nconst"], 39, 7) | field(jet["valid"], 46, 1) | field(jet["sat"], 47, 1))


def pack_met(met):
    return (field(met["px"], 0, 16) | field(met["py"], 16, 16) | field(met["mag"], 32, 16)
            | field(met["phi"], 48, 11) | field(met["sumet"], 59, 16) | field(met["sat"], 75, 1))


def pack_hinfo(h):
    return (field(h["bx"], 0, 12) | field(h["orbit"], 12, 1) | field(h["vtx_miss"], 13, 1)
            | field(h["in_trunc"], 14, 1) | field(h["link_err"], 15, 1) | field(h["epoch"], 16, 1)
            | field(h["proto"], 17, 1) | field(h["align"], 18, 1) | field(h["event"], 19, 32))


def random_jet(rng, pool, valid=None):
    valid = int(rng.random() < 0.7) if valid is None else valid
    roll = rng.random()
    if roll < 0.5:
        pt = rng.choice(pool)
    elif roll < 0.55:
        pt = 0xFFFF
    else:
        pt = rng.randrange(1 << 16)
    # a jet that does not exist carries whatever the engine left
    return dict(valid=valid, pt=pt, eta=rng.randrange(1 << 12), phi=rng.randrange(1 << 11),
                nconst=rng.randrange(1 << 7), sat=int(rng.random() < 0.1))


def random_event(rng, njet, epoch, number, fill=None):
    pool = [rng.randrange(1, 400) for _ in range(3)]
    jets = [random_jet(rng, pool, None if fill is None else int(rng.random() < fill))
            for _ in range(njet)]
    met = dict(px=rng.getrandbits(16), py=rng.getrandbits(16), mag=rng.getrandbits(16),
               phi=rng.getrandbits(11), sumet=rng.getrandbits(16), sat=int(rng.random() < 0.3))
    hinfo = dict(bx=rng.randrange(4096), orbit=rng.randrange(2), vtx_miss=rng.randrange(2),
                 in_trunc=rng.randrange(2), link_err=rng.randrange(2), epoch=epoch,
                 proto=rng.randrange(2), align=rng.randrange(2), event=number)
    return dict(jets=jets, trunc=int(rng.random() < 0.3), met=met, hinfo=hinfo)


# -----------------------------------------------------------------------------
# Reference model, from the specifications
# -----------------------------------------------------------------------------
def beats(a, b, jets):
    """Jet a beats jet b (design specification, ranking)."""
    ja, jb = jets[a], jets[b]
    if ja["valid"] != jb["valid"]:
        return bool(ja["valid"])
    if ja["valid"] and ja["pt"] != jb["pt"]:
        return ja["pt"] > jb["pt"]
    return a < b


def jet_word(jet):
    return (field(jet["pt"], 0, 16) | field(jet["eta"], 16, 12) | field(jet["phi"], 28, 11)
            | field(jet["nconst"], 39, 7))


def frame_model(event, jet_thr):
    """Output beats 0 to 14 as (tvalid, tdata, tlast, tuser), and the status flags."""
    jets = event["jets"]
    njet = len(jets)
    order = [None] * njet
    for a in range(njet):
        rank = sum(beats(b, a, jets) for b in range(njet) if b != a)
        order[rank] = a
    h = event["hinfo"]
    met = event["met"]
    jet_sat = int(any(j["valid"] and j["sat"] for j in jets))
    header = (field(h["bx"], 0, 12) | field(h["orbit"], 12, 1) | field(h["vtx_miss"], 13, 1)
              | field(h["in_trunc"], 14, 1) | field(h["link_err"], 15, 1)
              | field(h["epoch"], 16, 1) | field(h["proto"], 17, 1) | field(h["align"], 18, 1)
              | field(event["trunc"], 19, 1) | field(jet_sat, 20, 1) | field(met["sat"], 21, 1)
              | field(h["event"], 32, 32))
    words = [header]
    for q in range(JET_BEATS):
        word = 0
        if q < njet:
            jet = jets[order[q]]
            if jet["valid"] and jet["pt"] >= jet_thr:
                word = jet_word(jet)
        words.append(word)
    words.append(field(met["px"], 0, 16) | field(met["py"], 16, 16))
    words.append(field(met["mag"], 0, 16) | field(met["phi"], 16, 11) | field(met["sumet"], 32, 16))
    frame = [(1, w, int(b == OUT_BEATS - 1), int(b == 0)) for b, w in enumerate(words)]
    stats = (event["trunc"], jet_sat, met["sat"])
    return frame, stats


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
def cfg_word(rng, jet_thr):
    word = rng.getrandbits(CFG_W)
    word &= ~(((1 << CFG_JET_THR[1]) - 1) << CFG_JET_THR[0])
    return word | field(jet_thr, *CFG_JET_THR)


class Bench:
    def __init__(self, dut, rng, ncycles, njet):
        self.dut = dut
        self.rng = rng
        self.njet = njet
        self.ncycles = ncycles
        self.rst_n = [1] * ncycles
        self.ranks = {}
        self.thr = {}
        self.held = [[False] * ncycles, [False] * ncycles]
        self.banks = [[None] * ncycles, [None] * ncycles]

    def event(self, cycle, event, jet_thr):
        """One event whose os_rank is on cycle; its bank holds over its lifetime."""
        epoch = event["hinfo"]["epoch"]
        self.ranks[cycle] = event
        self.thr[cycle] = jet_thr
        first = max(0, cycle - T_RANK + 2)
        last = min(self.ncycles, cycle + LATENCY - T_RANK + OUT_BEATS)
        for c in range(first, last):
            if self.held[epoch][c] and self.banks[epoch][c] != jet_thr:
                raise ValueError(f"bank {epoch} already holds another JET_THR on cycle {c}")
            self.held[epoch][c] = True
            self.banks[epoch][c] = jet_thr

    def reset(self, first, last):
        for c in range(first, min(last, self.ncycles)):
            self.rst_n[c] = 0

    def expected(self):
        """Output and status per cycle; a reset cycle clears what is in flight."""
        out = {}
        for t, event in self.ranks.items():
            frame, stats = frame_model(event, self.thr[t])
            for b, beat in enumerate(frame):
                c = t + LATENCY - T_RANK + b
                # every cycle from os_rank to the one before the beat is out of reset
                if c >= self.ncycles or not all(self.rst_n[t:c]):
                    break
                out[c] = (beat, stats if b == 0 else (0, 0, 0))
        return out

    def apply(self, c):
        dut, rng = self.dut, self.rng
        dut.rst_n.value = self.rst_n[c]
        for epoch, port in ((0, dut.cfg_bank0), (1, dut.cfg_bank1)):
            if self.held[epoch][c]:
                port.value = cfg_word(rng, self.banks[epoch][c])
            else:
                port.value = rng.getrandbits(CFG_W)
        event = self.ranks.get(c)
        if event is not None:
            jets = 0
            for t, jet in enumerate(event["jets"]):
                jets |= pack_jet(jet) << (JET_W * t)
            dut.os_rank.value = 1
            dut.cone_jets.value = jets
            dut.cone_trunc.value = event["trunc"]
            dut.met_result.value = pack_met(event["met"])
            dut.os_hinfo.value = pack_hinfo(event["hinfo"])
        else:
            dut.os_rank.value = 0
            dut.cone_jets.value = rng.getrandbits(JET_W * self.njet)
            dut.cone_trunc.value = rng.randrange(2)
            dut.met_result.value = rng.getrandbits(METR_W)
            dut.os_hinfo.value = rng.getrandbits(HINFO_W)

    async def run(self):
        dut = self.dut
        want = self.expected()
        errors = []
        frames = 0
        # flops start random, so checks begin once a reset has been sampled
        checking = False
        for c in range(self.ncycles):
            await FallingEdge(dut.clk)
            self.apply(c)
            checking = checking or (c > 0 and not self.rst_n[c - 1])
            if not checking:
                continue
            beat, stats = want.get(c, ((0, 0, 0, 0), (0, 0, 0)))
            got = (int(dut.m_jet_tvalid.value), int(dut.m_jet_tdata.value),
                   int(dut.m_jet_tlast.value), int(dut.m_jet_tuser.value))
            if got != beat:
                errors.append(f"cycle {c}: got {got[0]} {got[1]:016x} {got[2]} {got[3]}, "
                              f"expected {beat[0]} {beat[1]:016x} {beat[2]} {beat[3]}")
            got_stats = (int(dut.os_stat_jet_trunc.value), int(dut.os_stat_jet_sat.value),
                         int(dut.os_stat_met_sat.value))
            if got_stats != stats:
                errors.append(f"cycle {c}: status {got_stats}, expected {stats}")
            frames += beat[3]
        for line in errors[:30]:
            dut._log.error(line)
        assert not errors, f"{len(errors)} mismatches"
        return frames


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
    njet = len(dut.cone_jets) // JET_W
    dut._log.info(f"NJET {njet}")
    return njet


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def back_to_back(dut):
    """An os_rank every 48 cycles, both epochs, random jets and thresholds."""
    njet = await setup(dut)
    rng = random.Random(31)
    nevents = 12
    first = 10
    bench = Bench(dut, rng, first + FRAME * nevents + 30, njet)
    bench.reset(0, 3)
    thr = [rng.randrange(1, 300), rng.randrange(1, 300)]
    for e in range(nevents):
        epoch = (e // 4) & 1
        if e % 4 == 0:
            thr[epoch] = rng.choice([0, rng.randrange(1, 400), 0xFFFF])
        event = random_event(rng, njet, epoch, e)
        bench.event(first + FRAME * e, event, thr[epoch])
    frames = await bench.run()
    assert frames == nevents


@cocotb.test()
async def ties_and_thresholds(dut):
    """Equal pT, no jets, every jet, and JET_THR at 0, a jet's pT and 65535."""
    njet = await setup(dut)
    rng = random.Random(32)
    first = 5
    cases = []
    # all equal and existing, threshold at that pT
    cases.append(([dict(valid=1, pt=77, eta=t, phi=t, nconst=t + 1, sat=0)
                   for t in range(njet)], 77))
    # no jet exists, garbage fields and saturation bits
    cases.append(([dict(random_jet(rng, [5]), valid=0, sat=1) for _ in range(njet)], 0))
    # existing jets after missing ones, equal pT across the gap
    cases.append(([dict(random_jet(rng, [9, 12]), valid=t % 2) for t in range(njet)], 0))
    # full scale pT, saturated, threshold 65535
    cases.append(([dict(random_jet(rng, [0xFFFF]), valid=1, pt=0xFFFF, sat=t % 2)
                   for t in range(njet)], 0xFFFF))
    # ascending pT, threshold between two of them
    cases.append(([dict(random_jet(rng, [1]), valid=1, pt=10 * (t + 1))
                   for t in range(njet)], 10 * (njet // 2) + 5))
    # pT 0 on an existing jet, threshold 0 and 1
    cases.append(([dict(random_jet(rng, [0]), valid=1, pt=0) for _ in range(njet)], 0))
    cases.append(([dict(random_jet(rng, [0, 1]), valid=1) for _ in range(njet)], 1))
    # Four frames apart, so a bank can change between two events of its epoch.
    spacing = 4 * FRAME
    bench = Bench(dut, rng, first + spacing * len(cases) + 30, njet)
    bench.reset(0, 3)
    for e, (jets, thr) in enumerate(cases):
        event = random_event(rng, njet, e & 1, e)
        event["jets"] = jets
        bench.event(first + spacing * e, event, thr)
    frames = await bench.run()
    assert frames == len(cases)


@cocotb.test()
async def reset_in_flight(dut):
    """Resets between os_rank and the header, mid frame, and an os_rank right after."""
    njet = await setup(dut)
    rng = random.Random(33)
    first = 4
    nevents = 8
    bench = Bench(dut, rng, first + FRAME * nevents + 30, njet)
    bench.reset(0, 3)
    times = [first + FRAME * e for e in range(nevents)]
    # event 2 lost in the rank pipeline, event 4 cut after beat 5, event 6's
    # os_rank on the first cycle after a reset
    bench.reset(times[2] + 3, times[2] + 4)
    bench.reset(times[4] + 6 + 6, times[4] + 6 + 8)
    bench.reset(times[6] - 5, times[6])
    # a reset on the os_rank cycle itself loses that event
    bench.reset(times[7], times[7] + 1)
    for e, t in enumerate(times):
        bench.event(t, random_event(rng, njet, 0, e, fill=0.8), 50)
    frames = await bench.run()
    assert frames == nevents - 2


if __name__ == "__main__":
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "common"))
    import tqrun

    here = pathlib.Path(__file__).resolve().parent
    sources = tqrun.read_filelist(tqrun.RTL / "tq_jm_outsort.f")
    sva = here.parents[1] / "sva" / "tq_jm_outsort_chk.sv"
    tqrun.run_bench("jm_outsort", "tq_jm_outsort", sources + [sva], "tb_jm_outsort", here)
    # layout size, and a small odd size
    for njet in (4, 3):
        tqrun.run_bench(f"jm_outsort_j{njet}", "tq_jm_outsort", sources + [sva], "tb_jm_outsort",
                        here, extra_args=[f"-DTQJ_NJET={njet}"])
