# =============================================================================
# tb_puppi_pair.py : tq_puppi_pair term and reciprocal ROM testbench
# =============================================================================
import math
import pathlib
import random
import re
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from common import tqrun  # noqa: E402


def read_scalars():
    text = (tqrun.RTL / "tq_defs.vh").read_text()
    return {name: int(value) for name, value in
            re.findall(r"^`define\s+(TQ_\w+)\s+\(?(-?\d+)\)?\s*(?://.*)?$", text, re.M)}


D = read_scalars()
LOC_W = D["TQ_LOC_W"]
PT_W = D["TQ_PT_W"]
CLAMP = D["TQ_DR_CLAMP"]
ACC_MAX = (1 << D["TQ_ACC_W"]) - 1
RSQ_MAX = (1 << (D["TQ_DR2_W"] - 1)) - 1
LOC_MIN = -(1 << (LOC_W - 1))
LOC_MAX = (1 << (LOC_W - 1)) - 1
PT_MAX = (1 << PT_W) - 1

# Cycle on which each operand group is read, counted from the distances
RSQ_DELAY = 2
EXP_DELAY = 3
MANT_DELAY = 4
LATENCY = 6


# =============================================================================
# Reference arithmetic
# =============================================================================
RECIP = [int(math.floor(32768.0 / (129 + 2 * f) + 0.5)) for f in range(64)]


def msb(value):
    return value.bit_length() - 1


def charge_operands(pt):
    """Exponent and mantissa of pT squared, as the pre-stage supplies them."""
    q = pt * pt
    if q == 0:
        return 0, 0
    e_q = msb(q)
    return e_q, (q << (27 - e_q)) >> 20


def distance(vector):
    deta = min(abs(vector["ne_eta"] - vector["ch_eta"]), CLAMP)
    dphi = min(abs(vector["ne_phi"] - vector["ch_phi"]), CLAMP)
    return deta * deta + dphi * dphi


def reference_term(vector):
    if not (vector["ne_valid"] and vector["ch_ok"]):
        return 0
    d = distance(vector)
    if not (vector["rmin_sq"] <= d <= vector["rmax_sq"]):
        return 0
    q = vector["pt"] * vector["pt"]
    if q == 0:
        return 0
    e_q = msb(q)
    m_q = (q << (27 - e_q)) >> 20
    e_d = msb(d)
    f = ((d << (13 - e_d)) >> 7) & 63
    product = m_q * RECIP[f]
    shift = e_q - e_d - 3
    term = product << shift if shift >= 0 else product >> -shift
    return min(term, ACC_MAX)


def recip_index(d):
    return ((d << (13 - msb(d))) >> 7) & 63


# =============================================================================
# Stimulus
# =============================================================================
# Every dR2 reachable from two clamped offsets, with one pair of offsets each
SQUARE_SUMS = {}
for a in range(CLAMP + 1):
    for b in range(CLAMP + 1):
        SQUARE_SUMS.setdefault(a * a + b * b, []).append((a, b))


def place(rng, offset):
    """Two local coordinates whose difference has magnitude offset."""
    low = LOC_MIN + offset
    first = rng.randint(low, LOC_MAX)
    second = first - offset
    return (first, second) if rng.random() < 0.5 else (second, first)


def make_vector(rng, deta, dphi, pt, rmin_sq=1, rmax_sq=RSQ_MAX, ne_valid=1, ch_ok=1):
    ne_eta, ch_eta = place(rng, deta)
    ne_phi, ch_phi = place(rng, dphi)
    return {"ne_eta": ne_eta, "ne_phi": ne_phi, "ch_eta": ch_eta, "ch_phi": ch_phi,
            "ne_valid": ne_valid, "ch_ok": ch_ok, "rmin_sq": rmin_sq, "rmax_sq": rmax_sq,
            "pt": pt}


def at_distance(rng, d, pt, **options):
    deta, dphi = rng.choice(SQUARE_SUMS[d])
    if rng.random() < 0.5:
        deta, dphi = dphi, deta
    return make_vector(rng, deta, dphi, pt, **options)


def random_pt(rng):
    return rng.choice([rng.randint(1, 63), rng.randint(1, 2000), rng.randint(1, PT_MAX), PT_MAX])


# =============================================================================
# Driver and monitor
# =============================================================================
def mask(value, width):
    return value & ((1 << width) - 1)


async def start(dut, seed):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await FallingEdge(dut.clk)
    return rng


async def run(dut, rng, vectors):
    """Stream one vector a cycle and compare every term with the reference.

    Each operand group is driven on the cycle its stage reads it, and slots
    between groups carry noise, so a stage that samples on the wrong cycle
    picks up another vector's operands.
    """
    errors = []
    checked = 0
    for cycle in range(len(vectors) + LATENCY + 1):
        origin = cycle - LATENCY
        if 0 <= origin < len(vectors):
            want = reference_term(vectors[origin])
            got = dut.term.value.to_unsigned()
            checked += 1
            if got != want:
                errors.append(f"vector {origin} {vectors[origin]} d={distance(vectors[origin])}: "
                              f"term {got:#x} != {want:#x}")

        if cycle < len(vectors):
            vector = vectors[cycle]
            dut.ne_eta.value = mask(vector["ne_eta"], LOC_W)
            dut.ne_phi.value = mask(vector["ne_phi"], LOC_W)
            dut.ch_eta.value = mask(vector["ch_eta"], LOC_W)
            dut.ch_phi.value = mask(vector["ch_phi"], LOC_W)
            dut.ne_valid.value = vector["ne_valid"]
            dut.ch_ok.value = vector["ch_ok"]
        else:
            dut.ne_valid.value = 0
            dut.ch_ok.value = rng.getrandbits(1)

        index = cycle - RSQ_DELAY
        if 0 <= index < len(vectors):
            dut.rmin_sq.value = vectors[index]["rmin_sq"]
            dut.rmax_sq.value = vectors[index]["rmax_sq"]
        else:
            dut.rmin_sq.value = rng.getrandbits(len(dut.rmin_sq))
            dut.rmax_sq.value = rng.getrandbits(len(dut.rmax_sq))

        index = cycle - EXP_DELAY
        exp_q = charge_operands(vectors[index]["pt"])[0] if 0 <= index < len(vectors) else None
        dut.exp_q.value = rng.randint(0, 27) if exp_q is None else exp_q

        index = cycle - MANT_DELAY
        mant_q = charge_operands(vectors[index]["pt"])[1] if 0 <= index < len(vectors) else None
        dut.mant_q.value = rng.randint(128, 255) if mant_q is None else mant_q

        await FallingEdge(dut.clk)
    assert not errors, "\n".join(errors[:20]) + f"\n{len(errors)} mismatches"
    return checked


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def recip_sweep(dut):
    """Every RECIP address at dR2 exponents 6 to 13, in random order."""
    rng = await start(dut, 1)
    vectors = []
    covered = {}
    for exponent in range(6, 14):
        step = 1 << (exponent - 6)
        for f in range(64):
            low = (64 + f) * step
            reachable = [d for d in range(low, low + step) if d in SQUARE_SUMS]
            if not reachable:
                continue
            for d in rng.sample(reachable, min(2, len(reachable))):
                assert recip_index(d) == f and msb(d) == exponent
                vectors.append(at_distance(rng, d, random_pt(rng)))
                covered.setdefault(exponent, set()).add(f)
    rng.shuffle(vectors)

    # short bins at small exponents miss a few sums of two squares
    for exponent in range(9, 14):
        assert covered[exponent] == set(range(64)), (exponent, sorted(covered[exponent]))
    assert sum(1 for v in vectors if reference_term(v)) > 0.9 * len(vectors)
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def recip_sweep_fixed_charge(dut):
    """Every RECIP address with one pT, so the term steps follow the table."""
    rng = await start(dut, 2)
    vectors = []
    for pt in (181, 1000, PT_MAX):
        for f in range(64):
            low = (64 + f) << 4
            d = rng.choice([d for d in range(low, low + 16) if d in SQUARE_SUMS])
            vectors.append(at_distance(rng, d, pt))
    terms = [reference_term(v) for v in vectors[:64]]
    assert len(set(terms)) > 40
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def cone_edges(dut):
    """dR2 one below, at and one above each cone limit."""
    rng = await start(dut, 3)
    vectors = []
    for radius in (1, 2, 3, 5, 8, 13, 24, 47, 64, 72, 100, 127):
        edge = radius * radius
        for d in (edge - 1, edge, edge + 1):
            if d not in SQUARE_SUMS:
                continue
            pt = random_pt(rng)
            vectors.append(at_distance(rng, d, pt, rmin_sq=edge, rmax_sq=RSQ_MAX))
            vectors.append(at_distance(rng, d, pt, rmin_sq=1, rmax_sq=edge))
            vectors.append(at_distance(rng, d, pt, rmin_sq=edge, rmax_sq=edge))

    # threshold between two representable distances
    for d in (2, 50, 1000, 5184):
        vectors.append(at_distance(rng, d, 300, rmin_sq=d + 1, rmax_sq=RSQ_MAX))
        vectors.append(at_distance(rng, d, 300, rmin_sq=1, rmax_sq=d - 1))

    # zero distance, and an empty cone
    vectors.append(make_vector(rng, 0, 0, 500, rmin_sq=1))
    vectors.append(at_distance(rng, 100, 500, rmin_sq=200, rmax_sq=100))

    # gating with the pair well inside the cone
    for ne_valid, ch_ok in ((0, 1), (1, 0), (0, 0), (1, 1)):
        vectors.append(at_distance(rng, 25, 900, ne_valid=ne_valid, ch_ok=ch_ok))

    inside = sum(1 for v in vectors if reference_term(v))
    assert 0 < inside < len(vectors)
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def clamp_and_range(dut):
    """Offsets past the clamp, up to the full span of the local coordinates."""
    rng = await start(dut, 4)
    vectors = []
    span = LOC_MAX - LOC_MIN
    for deta in (CLAMP, CLAMP + 1, 200, 511, 512, span):
        for dphi in (0, 3, 15, 16):
            vectors.append(make_vector(rng, deta, dphi, random_pt(rng)))
            vectors.append(make_vector(rng, dphi, deta, random_pt(rng)))
    for deta, dphi in ((span, span), (CLAMP + 1, CLAMP + 1)):
        vectors.append(make_vector(rng, deta, dphi, PT_MAX, rmax_sq=RSQ_MAX))

    # opposite corners of the coordinate range
    for ne, ch in ((LOC_MIN, LOC_MAX), (LOC_MAX, LOC_MIN), (LOC_MIN, LOC_MIN + 5)):
        vector = make_vector(rng, 0, 4, 700)
        vector["ne_eta"], vector["ch_eta"] = ne, ch
        vectors.append(vector)
    assert any(reference_term(v) for v in vectors if abs(v["ne_eta"] - v["ch_eta"]) > CLAMP)
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def saturation_and_shift(dut):
    """Every scale from a full right shift to a saturated term."""
    rng = await start(dut, 5)
    vectors = []
    for pt in (1, 2, 3, 11, 64, 181, 1024, 4096, 8191, 16000, PT_MAX):
        for d in (1, 2, 4, 5, 9, 64, 130, 1024, 4096, 10000, 16129, 16354):
            vectors.append(at_distance(rng, d, pt))
    shifts = {msb(v["pt"] ** 2) - msb(distance(v)) - 3 for v in vectors}
    terms = [reference_term(v) for v in vectors]
    assert min(shifts) <= -16 and max(shifts) == 24
    assert ACC_MAX in terms and 0 in terms
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def random_pairs(dut):
    """Random pairs, cones and gating."""
    rng = await start(dut, 6)
    vectors = []
    for _ in range(3000):
        rmin = rng.randint(1, 72)
        rmax = rng.randint(rmin, 72) if rng.random() < 0.9 else rng.randint(1, 127)
        vector = make_vector(rng, rng.randint(0, 90), rng.randint(0, 90), random_pt(rng),
                             rmin_sq=rmin * rmin, rmax_sq=min(rmax * rmax, RSQ_MAX),
                             ne_valid=int(rng.random() < 0.9), ch_ok=int(rng.random() < 0.9))
        vectors.append(vector)
    assert sum(1 for v in vectors if reference_term(v)) > 300
    assert await run(dut, rng, vectors) == len(vectors)


if __name__ == "__main__":
    tqrun.run_bench("puppi_pair", "tq_puppi_pair", tqrun.read_filelist(tqrun.RTL / "tq_puppi.f"),
                    "tb_puppi_pair", HERE)
