# =============================================================================
# tb_puppi_fin.py : tq_puppi_fin weight and log2 ROM testbench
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


def read_defines():
    text = (tqrun.RTL / "tq_defs.vh").read_text()
    scalars = {name: int(value) for name, value in
               re.findall(r"^`define\s+(TQ_\w+)\s+\(?(-?\d+)\)?\s*(?://.*)?$", text, re.M)}
    ranges = {name: (int(hi), int(lo)) for name, hi, lo in
              re.findall(r"^`define\s+(TQ_\w+)\s+(\d+):(\d+)\s*(?://.*)?$", text, re.M)}
    return scalars, ranges


D, R = read_defines()
ACC_W = D["TQ_ACC_W"]
ACC_MAX = (1 << ACC_W) - 1
ACC_FRAC = D["TQ_ACC_FRAC"]
ALPHA_W = D["TQ_ALPHA_W"]
ALPHA_MIN = -(1 << (ALPHA_W - 1))
ALPHA_MAX = (1 << (ALPHA_W - 1)) - 1
PT_W = D["TQ_PT_W"]
PT_MAX = (1 << PT_W) - 1
LOC_W = D["TQ_LOC_W"]
LOC_MIN = -(1 << (LOC_W - 1))
LOC_MAX = (1 << (LOC_W - 1)) - 1
NE_W = D["TQ_NE_W"]
CDF_N = D["TQ_CDF_N"]
CDF_EW = D["TQ_CDF_EW"]
ETA_CTR = (D["TQ_ETA_CTR0"], D["TQ_ETA_CTR1"])
FWD_MAX = (1 << (D["TQ_GETA_W"] - 1)) - 1

PT_FIELD = R["TQ_NE_PT"]
ETA_FIELD = R["TQ_NE_ETA"]
WEIGHT_FIELD = R["TQ_NE_WEIGHT"]
VALID_BIT = D["TQ_NE_VALID"]

# Cycle on which each input group is read, counted from the accumulator
PARAM_DELAY = 1
CDF_DELAY = 6
LATENCY = 11


# =============================================================================
# Reference arithmetic
# =============================================================================
LOG2 = [int(math.floor(64.0 * math.log2(1.0 + (j + 0.5) / 64.0) + 0.5)) for j in range(64)]


def msb(value):
    return value.bit_length() - 1


def field(word, bits):
    hi, lo = bits
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


def with_field(word, bits, value):
    hi, lo = bits
    width_mask = (1 << (hi - lo + 1)) - 1
    return (word & ~(width_mask << lo)) | ((value & width_mask) << lo)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def log2_index(acc):
    return ((acc << (35 - msb(acc))) >> 29) & 63


def alpha_of(acc):
    return ((msb(acc) - ACC_FRAC) << 6) + LOG2[log2_index(acc)]


def reference(vector):
    """Expected output record, and the alpha, x and weight behind it."""
    rec = vector["rec"]
    if not (rec >> VALID_BIT) & 1:
        return rec, None
    params = vector["params"]
    leta = signed(field(rec, ETA_FIELD), LOC_W)
    side = "f_" if abs(leta + ETA_CTR[vector["row"]]) >= params["eta_fwd"] else "c_"
    med, irms, ptcut = params[side + "med"], params[side + "irms"], params[side + "ptcut"]
    pt = field(rec, PT_FIELD)
    acc = vector["acc"]
    detail = {"side": side, "alpha": None, "x": None, "w": 0}
    if acc and pt >= ptcut:
        alpha = alpha_of(acc)
        detail["alpha"] = alpha
        diff = alpha - med
        if diff > 0:
            x = (diff * irms) >> 6
            detail["x"] = x
            cdf = vector["cdf"]
            if x >= 256:
                detail["w"] = cdf[16]
            else:
                s, u = x >> 4, x & 15
                detail["w"] = cdf[s] + (((cdf[s + 1] - cdf[s]) * u) >> 4)
    w = detail["w"]
    out = with_field(rec, PT_FIELD, (pt * w) >> 8)
    return with_field(out, WEIGHT_FIELD, w), detail


# =============================================================================
# Stimulus
# =============================================================================
def default_cdf():
    return [min(255, int(math.floor(256.0 * math.erf(i / (4.0 * math.sqrt(2.0))) + 0.5)))
            for i in range(CDF_N)]


# With unit slope the weight equals x below 240, so a weight read back checks
# x exactly, and with IRMS at 64 it checks alpha as well.
LINEAR_CDF = [min(255, 16 * i) for i in range(CDF_N)]
LINEAR_LIMIT = 240


def random_cdf(rng):
    return sorted(rng.randint(0, 255) for _ in range(CDF_N))


def record(rng, pt, leta, valid=1):
    rec = rng.getrandbits(NE_W)
    rec = with_field(rec, PT_FIELD, pt)
    rec = with_field(rec, ETA_FIELD, leta)
    return with_field(rec, (VALID_BIT, VALID_BIT), valid)


def random_params(rng):
    return {"eta_fwd": rng.choice([rng.randint(0, 900), FWD_MAX]),
            "c_med": rng.randint(-600, 900), "c_irms": rng.randint(0, 255),
            "c_ptcut": rng.choice([0, rng.randint(0, 60)]),
            "f_med": rng.randint(-600, 900), "f_irms": rng.randint(0, 255),
            "f_ptcut": rng.choice([0, rng.randint(0, 60)])}


def random_leta(rng):
    return rng.choice([rng.randint(LOC_MIN, LOC_MAX), rng.randint(-300, 300)])


def transparent(rng, acc, pt, unit_irms):
    """A vector whose weight equals its x, on either parameter set.

    The unused set is tuned to a different x, so reading the wrong set shows.
    """
    alpha = alpha_of(acc)
    row = rng.getrandbits(1)
    leta = random_leta(rng)
    params = random_params(rng)
    params["c_ptcut"] = params["f_ptcut"] = 0
    for side in ("c_", "f_"):
        irms = 64 if unit_irms else rng.randint(1, 255)
        x = rng.randint(1, LINEAR_LIMIT - 1)
        diff = max(1, min((x << 6) // irms, alpha - ALPHA_MIN))
        while (diff * irms) >> 6 >= LINEAR_LIMIT:
            diff -= 1
        params[side + "irms"] = irms
        params[side + "med"] = max(ALPHA_MIN, min(ALPHA_MAX, alpha - diff))
    return {"acc": acc, "rec": record(rng, pt, leta), "row": row, "params": params,
            "cdf": LINEAR_CDF}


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


def drive_params(dut, params):
    dut.c_med.value = mask(params["c_med"], ALPHA_W)
    dut.c_irms.value = params["c_irms"]
    dut.c_ptcut.value = params["c_ptcut"]
    dut.f_med.value = mask(params["f_med"], ALPHA_W)
    dut.f_irms.value = params["f_irms"]
    dut.f_ptcut.value = params["f_ptcut"]


def pack_cdf(cdf):
    word = 0
    for index, value in enumerate(cdf):
        word |= value << (index * CDF_EW)
    return word


async def run(dut, rng, vectors):
    """Stream one neutral a cycle and compare every output record.

    Each input group is driven on the cycle its stage reads it and carries
    noise otherwise, so a stage that samples on the wrong cycle is caught.
    """
    errors = []
    checked = 0
    for cycle in range(len(vectors) + LATENCY + 1):
        origin = cycle - LATENCY
        if 0 <= origin < len(vectors):
            want, detail = reference(vectors[origin])
            got = dut.rec_out.value.to_unsigned()
            checked += 1
            if got != want:
                errors.append(f"vector {origin} acc={vectors[origin]['acc']:#x} {detail}: "
                              f"weight {field(got, WEIGHT_FIELD)} pt {field(got, PT_FIELD)}, "
                              f"record {got:#x} != {want:#x}")

        if cycle < len(vectors):
            vector = vectors[cycle]
            dut.acc.value = vector["acc"]
            dut.rec.value = vector["rec"]
            dut.row.value = vector["row"]
            dut.eta_fwd.value = vector["params"]["eta_fwd"]
        else:
            dut.acc.value = rng.getrandbits(ACC_W)
            dut.rec.value = rng.getrandbits(NE_W)
            dut.row.value = rng.getrandbits(1)
            dut.eta_fwd.value = rng.getrandbits(len(dut.eta_fwd))

        index = cycle - PARAM_DELAY
        if 0 <= index < len(vectors):
            drive_params(dut, vectors[index]["params"])
        else:
            drive_params(dut, random_params(rng))

        index = cycle - CDF_DELAY
        if 0 <= index < len(vectors):
            dut.cdf.value = pack_cdf(vectors[index]["cdf"])
        else:
            dut.cdf.value = pack_cdf(random_cdf(rng))

        await FallingEdge(dut.clk)
    assert not errors, "\n".join(errors[:20]) + f"\n{len(errors)} mismatches"
    return checked


# =============================================================================
# Tests
# =============================================================================
def sweep_accumulators(rng, exponents):
    """Accumulators whose LOG2 index takes every value at each exponent."""
    values = []
    for exponent in exponents:
        for j in range(64):
            low = rng.getrandbits(exponent - 6) if exponent > 6 else 0
            acc = ((64 + j) << (exponent - 6)) | low
            assert msb(acc) == exponent and log2_index(acc) == j
            values.append(acc)
    return values


@cocotb.test()
async def log2_sweep_alpha(dut):
    """Every LOG2 address at eight exponents, alpha read through a unit table."""
    rng = await start(dut, 1)
    vectors = []
    for acc in sweep_accumulators(rng, (6, 9, 12, 16, 20, 25, 30, 35)):
        vectors.append(transparent(rng, acc, rng.randint(1, PT_MAX), unit_irms=True))

    # accumulators below 64, where the index holds fewer bits
    for acc in range(1, 64):
        vectors.append(transparent(rng, acc, rng.randint(1, PT_MAX), unit_irms=True))
    vectors.append(transparent(rng, ACC_MAX, PT_MAX, unit_irms=True))
    rng.shuffle(vectors)

    details = [reference(v)[1] for v in vectors]
    assert all(d["w"] == d["x"] == d["alpha"] - v["params"][d["side"] + "med"]
               for d, v in zip(details, vectors))
    assert {d["side"] for d in details} == {"c_", "f_"}
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def log2_sweep_scaled(dut):
    """Every LOG2 address again, x read through a unit table with random IRMS."""
    rng = await start(dut, 2)
    vectors = []
    for acc in sweep_accumulators(rng, (7, 12, 13, 18, 24, 28, 33, 35)):
        vectors.append(transparent(rng, acc, rng.randint(1, PT_MAX), unit_irms=False))
    details = [reference(v)[1] for v in vectors]
    assert all(d["x"] is not None and d["w"] == d["x"] for d in details)
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def log2_sweep_default_cdf(dut):
    """Every LOG2 address with the default table and random parameters."""
    rng = await start(dut, 3)
    vectors = []
    for acc in sweep_accumulators(rng, (6, 10, 14, 19, 23, 27, 31, 35)):
        params = random_params(rng)
        for side in ("c_", "f_"):
            params[side + "med"] = alpha_of(acc) - rng.randint(-20, 400)
            params[side + "irms"] = rng.randint(16, 160)
        vectors.append({"acc": acc, "rec": record(rng, rng.randint(0, PT_MAX), random_leta(rng)),
                        "row": rng.getrandbits(1), "params": params, "cdf": default_cdf()})
    weights = [reference(v)[1]["w"] for v in vectors]
    assert sum(1 for w in weights if 0 < w < 255) > 200
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def central_and_forward(dut):
    """Both rows at the forward threshold and one LSB either side of it."""
    rng = await start(dut, 4)
    vectors = []
    for row in (0, 1):
        for leta in (LOC_MIN, -300, -5, 0, 5, 300, LOC_MAX):
            geta = abs(leta + ETA_CTR[row])
            for eta_fwd in (geta - 1, geta, geta + 1, 0, FWD_MAX):
                if not 0 <= eta_fwd <= FWD_MAX:
                    continue
                vector = transparent(rng, rng.randint(1 << 10, 1 << 30), 1000, unit_irms=True)
                vector["row"] = row
                vector["rec"] = with_field(vector["rec"], ETA_FIELD, leta)
                vector["params"]["eta_fwd"] = eta_fwd
                vectors.append(vector)
    sides = [reference(v)[1]["side"] for v in vectors]
    assert sides.count("c_") > 10 and sides.count("f_") > 10
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def weight_edges(dut):
    """Zero accumulator, PTCUT, diff at zero, x at the end of the table."""
    rng = await start(dut, 5)
    vectors = []

    def add(acc, pt, med, irms, ptcut, cdf=None, valid=1):
        params = {"eta_fwd": FWD_MAX, "c_med": med, "c_irms": irms, "c_ptcut": ptcut,
                  "f_med": ALPHA_MAX, "f_irms": 0, "f_ptcut": PT_MAX}
        vectors.append({"acc": acc, "rec": record(rng, pt, rng.randint(-200, 200), valid),
                        "row": rng.getrandbits(1), "params": params,
                        "cdf": cdf or default_cdf()})

    acc = 0x123456789 & ACC_MAX
    alpha = alpha_of(acc)
    add(0, 5000, ALPHA_MIN, 255, 0)
    for ptcut in (0, 1, 40):
        for pt in (max(0, ptcut - 1), ptcut, ptcut + 1):
            add(acc, pt, alpha - 50, 100, ptcut)
    for diff in (-1, 0, 1, 2):
        add(acc, 3000, alpha - diff, 255, 0)
        add(acc, 3000, alpha - diff, 64, 0, LINEAR_CDF)

    # x around the end of the table, with IRMS at 64 so x equals diff
    for x in (239, 240, 241, 254, 255, 256, 257, 1000):
        add(acc, 3000, alpha - x, 64, 0, LINEAR_CDF)
        add(acc, 3000, alpha - x, 64, 0, random_cdf(rng))

    # largest diff and IRMS
    add(ACC_MAX, PT_MAX, ALPHA_MIN, 255, 0)
    add(1, PT_MAX, ALPHA_MAX, 255, 0)
    add(1, PT_MAX, ALPHA_MIN, 255, 0)

    # invalid neutrals leave unchanged
    for _ in range(4):
        add(rng.getrandbits(ACC_W), rng.randint(0, PT_MAX), ALPHA_MIN, 255, 0, valid=0)

    details = [reference(v)[1] for v in vectors]
    assert any(d and d["x"] is not None and d["x"] >= 256 for d in details)
    assert any(d and d["alpha"] is not None and d["x"] is None for d in details)
    assert await run(dut, rng, vectors) == len(vectors)


@cocotb.test()
async def random_neutrals(dut):
    """Random accumulators, records, parameter sets and tables."""
    rng = await start(dut, 6)
    vectors = []
    for _ in range(3000):
        exponent = rng.randint(0, ACC_W - 1)
        acc = rng.getrandbits(exponent + 1) if rng.random() < 0.95 else 0
        cdf = default_cdf() if rng.random() < 0.3 else random_cdf(rng)
        vectors.append({"acc": acc,
                        "rec": record(rng, rng.randint(0, PT_MAX), random_leta(rng),
                                      int(rng.random() < 0.9)),
                        "row": rng.getrandbits(1), "params": random_params(rng), "cdf": cdf})
    weights = [d["w"] for d in (reference(v)[1] for v in vectors) if d]
    assert sum(1 for w in weights if w) > 500
    assert await run(dut, rng, vectors) == len(vectors)


if __name__ == "__main__":
    tqrun.run_bench("puppi_fin", "tq_puppi_fin", tqrun.read_filelist(tqrun.RTL / "tq_puppi.f"),
                    "tb_puppi_fin", HERE)
