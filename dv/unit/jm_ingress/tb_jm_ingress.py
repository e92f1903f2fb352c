# =============================================================================
# tb_jm_ingress.py : tq_jm_ingress unit testbench
# =============================================================================
import os
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

# -----------------------------------------------------------------------------
# Frame and word layout
# -----------------------------------------------------------------------------
FRAME = 48
NREG = 6
NSTREAM = 3
RANKS_FRAME = 18
LAST_BEAT = 46

CAND_W = 38
LANE_W = 26
CFG_ETA_MAX = (37, 12)
CFG_W = 59

MASK64 = (1 << 64) - 1


def field(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def is_cand_beat(beat):
    return 1 <= beat <= LAST_BEAT and (beat - 1) % 8 < 6


def beat_place(beat):
    """Region and position of a candidate beat."""
    return (beat - 1) // 8, (beat - 1) % 8


# -----------------------------------------------------------------------------
# Reference model, from the interface specification
# -----------------------------------------------------------------------------
def candidate_word(rng, pt=None, eta=None, phi=None, weight=None):
    word = rng.getrandbits(64)
    word &= ~(((1 << 14) - 1) | (((1 << 12) - 1) << 14) | (((1 << 11) - 1) << 26)
              | (((1 << 8) - 1) << 40))
    pt = rng.randrange(1 << 14) if pt is None else pt
    eta = rng.randrange(-2048, 2048) if eta is None else eta
    phi = rng.randrange(-1024, 1024) if phi is None else phi
    weight = rng.randrange(1, 256) if weight is None else weight
    return word | field(pt, 0, 14) | field(eta, 14, 12) | field(phi, 26, 11) | field(weight, 40, 8)


def record(word, eta_max):
    """Slot record of a candidate that passed the frame checks."""
    pt = bits(word, 0, 14)
    eta = bits(word, 14, 12)
    phi = bits(word, 26, 11)
    weight = bits(word, 40, 8)
    use = int(pt != 0 and weight != 0 and abs(signed(eta, 12)) <= eta_max)
    return pt | (eta << 14) | (phi << 26) | (use << 37)


def lane_of(rec):
    return bits(rec, 0, 14) | (bits(rec, 26, 11) << 14) | (bits(rec, 37, 1) << 25)


def beat_error(beat, valid, user, last):
    """Protocol error of one stream beat of an aligned frame."""
    if beat == 0:
        return int(valid and user and last)
    if is_cand_beat(beat):
        return int(not (valid and not user and last == int(beat == LAST_BEAT)))
    return int(valid)


def cfg_word(rng, eta_max):
    word = rng.getrandbits(CFG_W)
    word &= ~(((1 << CFG_ETA_MAX[1]) - 1) << CFG_ETA_MAX[0])
    return word | field(eta_max, *CFG_ETA_MAX)


# -----------------------------------------------------------------------------
# Stimulus plan, one entry per cycle
# -----------------------------------------------------------------------------
class Cycle:
    def __init__(self, rng):
        self.rst_n = 1
        self.active = 0
        self.beat = rng.randrange(64)
        self.epoch = 0
        self.banks = [0, 0]
        # tvalid, tdata, tlast, tuser per stream
        self.streams = [(0, rng.getrandbits(64), rng.randrange(2), rng.randrange(2))
                        for _ in range(NSTREAM)]


class Plan:
    def __init__(self, rng, ncycles, nrank):
        self.rng = rng
        self.nrank = nrank
        self.cycles = [Cycle(rng) for _ in range(ncycles)]
        self.eta_max = [rng.randrange(4096), rng.randrange(4096)]
        self.epoch = 0

    def noise(self, first, last, prob=0.5):
        """Random traffic with no frame structure."""
        for c in range(first, min(last, len(self.cycles))):
            self.cycles[c].streams = [
                (int(self.rng.random() < prob), self.rng.getrandbits(64), self.rng.randrange(2),
                 self.rng.randrange(2)) for _ in range(NSTREAM)]

    def frame(self, start, errors=0.0, words=None, header_last=(), header_missing=()):
        """Stream beats of one event whose header is on cycle start."""
        rng = self.rng
        for b in range(FRAME):
            c = start + b
            if c >= len(self.cycles):
                return
            beats = []
            for s in range(NSTREAM):
                if b == 0:
                    beat = (1, rng.getrandbits(64), int(s in header_last), 1)
                    if s in header_missing:
                        beat = (rng.randrange(2), rng.getrandbits(64), rng.randrange(2), 0)
                elif is_cand_beat(b):
                    word = words(b, s) if words else candidate_word(rng, **self.pick(rng))
                    beat = (1, word, int(b == LAST_BEAT), 0)
                else:
                    beat = (0, rng.getrandbits(64), rng.randrange(2), rng.randrange(2))
                if b and rng.random() < errors:
                    beat = self.corrupt(beat, b)
                beats.append(beat)
            self.cycles[c].streams = beats

    def corrupt(self, beat, b):
        valid, data, last, user = beat
        kind = self.rng.randrange(4)
        if not is_cand_beat(b):
            return (1, data, self.rng.randrange(2), self.rng.randrange(2))
        if kind == 0:
            return (0, data, last, user)
        if kind == 1:
            return (valid, data, last, 1)
        if kind == 2:
            return (valid, data, 1 - last, user)
        return (valid, data, last, user)

    def pick(self, rng):
        """Field choices that sit on the contribution edges."""
        choice = {}
        roll = rng.random()
        if roll < 0.08:
            choice["pt"] = 0
        elif roll < 0.16:
            choice["weight"] = 0
        if rng.random() < 0.5:
            limit = self.eta_max[self.epoch]
            choice["eta"] = rng.choice([limit, limit + 1, -limit, -limit - 1, limit - 1,
                                        -2048, 2047, 0])
            choice["eta"] = max(-2048, min(2047, choice["eta"]))
        return choice

    def align(self, header, until=None):
        """tq_jm_ctrl's frame position: stage-1 beat 0 on header + 1."""
        for c in range(header + 1, len(self.cycles)):
            if until is not None and c >= until:
                break
            self.cycles[c].active = 1
            self.cycles[c].beat = (c - header - 1) % FRAME

    def reset(self, first, last):
        for c in range(first, min(last, len(self.cycles))):
            self.cycles[c].rst_n = 0
            self.cycles[c].active = 0

    def configure(self, snapshots):
        """Epoch and banks; the bank not in use changes every cycle."""
        epoch = 0
        banks = [cfg_word(self.rng, self.eta_max[0]), cfg_word(self.rng, self.eta_max[1])]
        for c, cyc in enumerate(self.cycles):
            if c in snapshots:
                epoch ^= 1
                self.eta_max[epoch] = snapshots[c]
                banks[epoch] = cfg_word(self.rng, snapshots[c])
            banks[epoch ^ 1] = self.rng.getrandbits(CFG_W)
            cyc.epoch = epoch
            cyc.banks = list(banks)


# -----------------------------------------------------------------------------
# Expected outputs
# -----------------------------------------------------------------------------
def stage1(plan, c):
    """Stream registers on cycle c, loaded from the ports on cycle c - 1."""
    prev = plan.cycles[c - 1]
    return [(valid if prev.rst_n else 0, data, last, user)
            for valid, data, last, user in prev.streams]


def expected(plan):
    """Per cycle: header flags and words, errors, lanes, and bank writes."""
    nrank = plan.nrank
    out = []
    writes = {}
    for c in range(len(plan.cycles)):
        exp = dict(seen=None, errors=None, lane_valid=None, lanes=None)
        out.append(exp)
        if c < 2:
            continue
        s1 = stage1(plan, c)
        exp["seen"] = [int(v and u) for v, _, _, u in s1]
        exp["words"] = [d for _, d, _, _ in s1]

        t = c - 1
        cyc = plan.cycles[t]
        s1_prev = stage1(plan, t)
        go = cyc.rst_n and cyc.active
        exp["errors"] = [int(go and beat_error(cyc.beat, v, u, last)) for v, _, last, u in s1_prev]
        cand = go and is_cand_beat(cyc.beat)
        exp["lane_valid"] = int(cand)
        if not cand:
            continue
        region, pos = beat_place(cyc.beat)
        eta_max = bits(cyc.banks[cyc.epoch], *CFG_ETA_MAX)
        lanes = []
        for s, (v, word, last, u) in enumerate(s1_prev):
            rank = 3 * pos + s
            good = v and not u and last == int(cyc.beat == LAST_BEAT)
            rec = record(word, eta_max) if good and rank < nrank else 0
            lanes.append((rec, good and rank < nrank))
            if rank < nrank:
                writes.setdefault(c + 1, []).append((nrank * region + rank, rec))
        exp["lanes"] = lanes
    return out, writes


# -----------------------------------------------------------------------------
# Run and compare
# -----------------------------------------------------------------------------
def apply(dut, cyc):
    dut.rst_n.value = cyc.rst_n
    dut.ing_active.value = cyc.active
    dut.ing_beat.value = cyc.beat
    dut.epoch.value = cyc.epoch
    dut.cfg_bank0.value = cyc.banks[0]
    dut.cfg_bank1.value = cyc.banks[1]
    ports = [(dut.s_pf0_tvalid, dut.s_pf0_tdata, dut.s_pf0_tlast, dut.s_pf0_tuser),
             (dut.s_pf1_tvalid, dut.s_pf1_tdata, dut.s_pf1_tlast, dut.s_pf1_tuser),
             (dut.s_pf2_tvalid, dut.s_pf2_tdata, dut.s_pf2_tlast, dut.s_pf2_tuser)]
    for (tvalid, tdata, tlast, tuser), (v, d, last, u) in zip(ports, cyc.streams):
        tvalid.value = v
        tdata.value = d
        tlast.value = last
        tuser.value = u


async def run(dut, plan):
    """Drive the plan and compare every output on every cycle."""
    nrank = plan.nrank
    exp, writes = expected(plan)
    bank = [None] * (NREG * nrank)
    errors = []
    counts = dict(errors=0, lanes=0, writes=0, use=0)
    for c, cyc in enumerate(plan.cycles):
        await FallingEdge(dut.clk)
        apply(dut, cyc)
        for slot, rec in writes.get(c, []):
            bank[slot] = rec
        want = exp[c]
        if want["seen"] is None:
            continue

        seen = int(dut.ing_hdr_seen.value)
        words = int(dut.ing_hdr_word.value)
        for s in range(NSTREAM):
            if (seen >> s) & 1 != want["seen"][s]:
                errors.append(f"cycle {c} stream {s}: ing_hdr_seen {(seen >> s) & 1}")
            elif want["seen"][s] and (words >> (64 * s)) & MASK64 != want["words"][s]:
                errors.append(f"cycle {c} stream {s}: ing_hdr_word differs")

        proto = int(dut.ing_proto_err.value)
        got = [(proto >> s) & 1 for s in range(NSTREAM)]
        if got != want["errors"]:
            errors.append(f"cycle {c}: ing_proto_err {got}, expected {want['errors']}")
        counts["errors"] += sum(want["errors"])

        valid = int(dut.met_lane_valid.value)
        if valid != want["lane_valid"]:
            errors.append(f"cycle {c}: met_lane_valid {valid}, expected {want['lane_valid']}")
        if want["lanes"]:
            lanes = int(dut.met_lanes.value)
            counts["lanes"] += 1
            for s, (rec, good) in enumerate(want["lanes"]):
                lane = (lanes >> (LANE_W * s)) & ((1 << LANE_W) - 1)
                # a faulty beat or dropped rank only has to clear the use bit
                if good and lane != lane_of(rec):
                    errors.append(f"cycle {c} lane {s}: {lane:07x}, expected {lane_of(rec):07x}")
                if not good and lane >> 25:
                    errors.append(f"cycle {c} lane {s}: use bit set on a null candidate")
                counts["use"] += (rec >> 37) & 1

        filled = int(dut.fill_bank.value)
        for slot, rec in enumerate(bank):
            if rec is None:
                continue
            got = (filled >> (CAND_W * slot)) & ((1 << CAND_W) - 1)
            if got != rec:
                errors.append(f"cycle {c} slot {slot}: {got:010x}, expected {rec:010x}")
        counts["writes"] += len(writes.get(c, []))
        if len(errors) > 40:
            break
    for line in errors[:40]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"
    return counts


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
    nrank = len(dut.fill_bank) // (NREG * CAND_W)
    dut._log.info(f"NRANK {nrank}")
    return nrank


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def clean_frames(dut):
    """Back-to-back frames without errors, epoch flips and a busy spare bank."""
    nrank = await setup(dut)
    rng = random.Random(21)
    start = 20
    plan = Plan(rng, start + 8 * FRAME + 4, nrank)
    plan.reset(0, 3)
    plan.noise(3, start)
    plan.align(start, until=start + 8 * FRAME + 1)
    # snapshot of event e on its cycle 1, seen from cycle 2
    plan.configure({start + FRAME * 2 + 2: 2047, start + FRAME * 5 + 2: 2048})
    for e in range(8):
        plan.epoch = 0 if e < 2 else (1 if e < 5 else 0)
        plan.frame(start + FRAME * e)
    counts = await run(dut, plan)
    assert counts["errors"] == 0
    assert counts["writes"] >= 7 * NREG * nrank
    assert 0 < counts["use"] < 7 * 36 * NSTREAM


@cocotb.test()
async def frame_errors(dut):
    """Faulty beats, idle beats with tvalid, header with tlast, missing header."""
    nrank = await setup(dut)
    rng = random.Random(22)
    start = 7
    plan = Plan(rng, start + 7 * FRAME + 4, nrank)
    plan.reset(0, 3)
    plan.noise(3, start)
    plan.align(start)
    plan.configure({})
    for e in range(7):
        plan.frame(start + FRAME * e, errors=[0.0, 0.1, 0.3, 1.0, 0.05, 0.5, 0.0][e],
                   header_last=[(), (0,), (1, 2), (), (2,), (), (0, 1, 2)][e],
                   header_missing=[(), (), (0,), (1,), (), (0, 1, 2), ()][e])
    counts = await run(dut, plan)
    assert counts["errors"] > 50


@cocotb.test()
async def unaligned_ignored(dut):
    """Traffic before alignment writes nothing and raises no error."""
    nrank = await setup(dut)
    rng = random.Random(23)
    start = 3 * FRAME + 5
    plan = Plan(rng, start + 3 * FRAME + 4, nrank)
    plan.reset(0, 3)
    plan.noise(3, start, prob=0.9)
    # well-formed frames before alignment are ignored too
    plan.frame(5)
    plan.frame(5 + FRAME)
    plan.align(start)
    plan.configure({})
    for e in range(3):
        plan.frame(start + FRAME * e, errors=0.05)
    await run(dut, plan)


@cocotb.test()
async def reset_mid_frame(dut):
    """A reset inside a frame stops checks and writes until the next alignment."""
    nrank = await setup(dut)
    rng = random.Random(24)
    start = 9
    plan = Plan(rng, start + 7 * FRAME + 4, nrank)
    plan.reset(0, 3)
    plan.noise(3, start)
    for e in range(7):
        plan.frame(start + FRAME * e, errors=0.05)
    # aligned on event 0, reset on beats 20 to 22 of event 1, aligned again
    # on event 3 with the header on the first cycle after the reset window
    hit = start + FRAME + 20
    plan.align(start, until=hit)
    plan.reset(hit, hit + 3)
    plan.align(start + 3 * FRAME)
    plan.configure({start + 3 * FRAME + 2: 100})
    await run(dut, plan)

    # reset ending right before a header beat
    plan = Plan(rng, 3 * FRAME, nrank)
    plan.reset(0, 5)
    plan.frame(5, errors=0.1)
    plan.align(5)
    plan.configure({})
    await run(dut, plan)


@cocotb.test()
async def eta_edges(dut):
    """|ETA| at and around ETA_MAX, -2048, zero PT and zero WEIGHT."""
    nrank = await setup(dut)
    rng = random.Random(25)
    start = 4
    plan = Plan(rng, start + 6 * FRAME + 4, nrank)
    plan.reset(0, 3)
    plan.align(start)
    limits = [2047, 2048, 0, 4095, 1, 550]
    snaps = {start + FRAME * e + 2: limits[e] for e in range(1, 6)}
    plan.eta_max[0] = limits[0]
    plan.configure(snaps)
    etas = [-2048, -2047, 2047, -1, 0, 1, 550, -550, 551, -551]
    for e in range(6):
        limit = limits[e]
        pool = etas + [max(-2048, min(2047, x)) for x in (limit, -limit, limit + 1, -limit - 1)]

        def words(b, s, pool=pool):
            kind = rng.randrange(10)
            return candidate_word(rng, eta=rng.choice(pool), pt=0 if kind == 0 else None,
                                  weight=0 if kind == 1 else None)
        plan.frame(start + FRAME * e, words=words)
    counts = await run(dut, plan)
    assert counts["use"] > 0


if __name__ == "__main__":
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "common"))
    import tqrun

    here = pathlib.Path(__file__).resolve().parent
    sources = tqrun.read_filelist(tqrun.RTL / "tq_jm_ingress.f")
    sva = here.parents[1] / "sva" / "tq_jm_ingress_chk.sv"
    tqrun.run_bench("jm_ingress", "tq_jm_ingress", sources + [sva], "tb_jm_ingress", here)
    # layout size, and a rank count that leaves a stream short
    for nrank in (6, 4):
        tqrun.run_bench(f"jm_ingress_r{nrank}", "tq_jm_ingress", sources + [sva], "tb_jm_ingress",
                        here, extra_args=[f"-DTQJ_NRANK={nrank}"])
