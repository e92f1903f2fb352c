# =============================================================================
# tb_puppi.py : tq_puppi pair sums and weights testbench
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
    """Scalar and bit-range macros of the shared header."""
    text = (tqrun.RTL / "tq_defs.vh").read_text()
    scalars = {}
    ranges = {}
    for name, body in re.findall(r"^`define\s+(TQ_\w+)\s+(.*?)\s*$", text, re.M):
        body = body.split("//")[0].strip()
        match = re.fullmatch(r"(\d+):(\d+)", body)
        if match:
            ranges[name] = (int(match.group(1)), int(match.group(2)))
            continue
        match = re.fullmatch(r"\(?(-?)(\d+)'s?d(\d+)\)?|\(?(-?\d+)\)?", body)
        if match:
            if match.group(4) is not None:
                scalars[name] = int(match.group(4))
            else:
                value = int(match.group(3))
                scalars[name] = -value if match.group(1) else value
            continue
        match = re.fullmatch(r"(\d+)'h([0-9a-fA-F]+)", body)
        if match:
            scalars[name] = int(match.group(2), 16)
    return scalars, ranges


D, R = read_defines()
NCH = D["TQ_NCH"]
NNE = D["TQ_NNE"]
CH_W = D["TQ_CH_W"]
NE_W = D["TQ_NE_W"]
CFG_W = D["TQ_CFG_W"]
TAG_W = D["TQ_TAG_W"]
EPOCH_BIT = D["TQ_TAG_EPOCH"]
LATENCY = D["TQ_T_OUT_IN"] - D["TQ_T_PUPPI_IN"]
REGION_CYC = D["TQ_REGION_CYC"]
CDF_N = D["TQ_CDF_N"]
CDF_EW = D["TQ_CDF_EW"]
CDF_LO = D["TQ_CFG_CDF_LO"]
ACC_MAX = (1 << D["TQ_ACC_W"]) - 1
ETA_CTR = (D["TQ_ETA_CTR0"], D["TQ_ETA_CTR1"])
CLAMP = D["TQ_DR_CLAMP"]

CH_FIELDS = {name[6:].lower(): R[name] for name in R if name.startswith("TQ_CH_")}
CH_FIELDS.update({"valid": (D["TQ_CH_VALID"],) * 2, "vtx": (D["TQ_CH_VTX"],) * 2,
                  "core": (D["TQ_CH_CORE"],) * 2})
NE_FIELDS = {name[6:].lower(): R[name] for name in R if name.startswith("TQ_NE_")}
NE_FIELDS.update({"valid": (D["TQ_NE_VALID"],) * 2, "core": (D["TQ_NE_CORE"],) * 2})
SIGNED = {"eta", "phi", "z0"}

CFG_FIELDS = {
    "r_pmin": R["TQ_CFG_R_PMIN"], "r_pmax": R["TQ_CFG_R_PMAX"],
    "eta_fwd": R["TQ_CFG_ETA_FWD"],
    "c_med": R["TQ_CFG_C_MED"], "c_irms": R["TQ_CFG_C_IRMS"], "c_ptcut": R["TQ_CFG_C_PTCUT"],
    "f_med": R["TQ_CFG_F_MED"], "f_irms": R["TQ_CFG_F_IRMS"], "f_ptcut": R["TQ_CFG_F_PTCUT"],
}
CFG_SIGNED = {"c_med", "f_med"}


# =============================================================================
# Records
# =============================================================================
def pack(fields, layout, width, base=0):
    word = base
    for name, value in fields.items():
        hi, lo = layout[name]
        mask = (1 << (hi - lo + 1)) - 1
        word = (word & ~(mask << lo)) | ((value & mask) << lo)
    return word & ((1 << width) - 1)


def unpack(word, layout):
    fields = {}
    for name, (hi, lo) in layout.items():
        size = hi - lo + 1
        value = (word >> lo) & ((1 << size) - 1)
        if name in SIGNED and value >> (size - 1):
            value -= 1 << size
        fields[name] = value
    return fields


def charged(pt, eta, phi, vtx=1, valid=1, rng=None):
    """Charged record with random z0, core and ID bits around the tested fields."""
    base = rng.getrandbits(CH_W) if rng else 0
    return pack({"pt": pt, "eta": eta, "phi": phi, "vtx": vtx, "valid": valid}, CH_FIELDS, CH_W, base)


def neutral(pt, eta, phi, valid=1, rng=None):
    base = rng.getrandbits(NE_W) if rng else 0
    return pack({"pt": pt, "eta": eta, "phi": phi, "valid": valid, "weight": 0}, NE_FIELDS, NE_W, base)


def empty_charged():
    return 0


def empty_neutral():
    return 0


def bus(records, width):
    word = 0
    for index, rec in enumerate(records):
        word |= rec << (index * width)
    return word


# =============================================================================
# Configuration bank
# =============================================================================
def default_cdf():
    return [min(255, int(math.floor(256.0 * math.erf(i / (4.0 * math.sqrt(2.0))) + 0.5)))
            for i in range(CDF_N)]


def default_cfg():
    return {
        "r_pmin": D["TQ_DEF_R_PMIN"], "r_pmax": D["TQ_DEF_R_PMAX"],
        "eta_fwd": D["TQ_DEF_ETA_FWD"],
        "c_med": D["TQ_DEF_C_MED"], "c_irms": D["TQ_DEF_C_IRMS"], "c_ptcut": D["TQ_DEF_C_PTCUT"],
        "f_med": D["TQ_DEF_F_MED"], "f_irms": D["TQ_DEF_F_IRMS"], "f_ptcut": D["TQ_DEF_F_PTCUT"],
        "cdf": default_cdf(),
    }


def random_cfg(rng):
    r_pmin = rng.randint(1, 12)
    cfg = {
        "r_pmin": r_pmin,
        "r_pmax": rng.randint(r_pmin, 72),
        "eta_fwd": rng.choice([rng.randint(0, 900), 500, 2047]),
        "c_med": rng.randint(-400, 700), "c_irms": rng.randint(0, 255),
        "c_ptcut": rng.choice([0, rng.randint(0, 60)]),
        "f_med": rng.randint(-400, 700), "f_irms": rng.randint(0, 255),
        "f_ptcut": rng.choice([0, rng.randint(0, 60)]),
    }
    if rng.random() < 0.3:
        cfg["cdf"] = default_cdf()
    else:
        cfg["cdf"] = sorted(rng.randint(0, 255) for _ in range(CDF_N))
    return cfg


def pack_cfg(cfg, rng):
    """Bank image; fields that tq_puppi does not read are random."""
    word = rng.getrandbits(CFG_W)
    word = pack({name: cfg[name] for name in CFG_FIELDS}, CFG_FIELDS, CFG_W, word)
    for index, value in enumerate(cfg["cdf"]):
        lo = CDF_LO + index * CDF_EW
        word = (word & ~(0xFF << lo)) | (value << lo)
    return word


# =============================================================================
# Reference model
# =============================================================================
def msb(value):
    return value.bit_length() - 1


RECIP = [int(math.floor(32768.0 / (129 + 2 * f) + 0.5)) for f in range(64)]
LOG2 = [int(math.floor(64.0 * math.log2(1.0 + (j + 0.5) / 64.0) + 0.5)) for j in range(64)]


def dr2(a, b):
    deta = min(abs(a["eta"] - b["eta"]), CLAMP)
    dphi = min(abs(a["phi"] - b["phi"]), CLAMP)
    return deta * deta + dphi * dphi


def neighbour_sum(n, chs, cfg):
    """Accumulator A of one valid neutral."""
    total = 0
    for c in chs:
        if not (c["valid"] and c["vtx"]):
            continue
        q = c["pt"] * c["pt"]
        if q == 0:
            continue
        d = dr2(n, c)
        if not (cfg["r_pmin"] ** 2 <= d <= cfg["r_pmax"] ** 2):
            continue
        e_q = msb(q)
        m_q = (q << (27 - e_q)) >> 20
        e_d = msb(d)
        f = ((d << (13 - e_d)) >> 7) & 63
        product = m_q * RECIP[f]
        shift = e_q - e_d - 3
        term = product << shift if shift >= 0 else product >> -shift
        total = min(total + min(term, ACC_MAX), ACC_MAX)
    return total


def weight(n, acc, cfg, region):
    geta = n["eta"] + ETA_CTR[region // 3]
    side = "f_" if abs(geta) >= cfg["eta_fwd"] else "c_"
    med, irms, ptcut = cfg[side + "med"], cfg[side + "irms"], cfg[side + "ptcut"]
    if acc == 0 or n["pt"] < ptcut:
        return 0, side, None
    k = msb(acc)
    j = ((acc << (35 - k)) >> 29) & 63
    alpha = ((k - 12) << 6) + LOG2[j]
    diff = alpha - med
    if diff <= 0:
        return 0, side, alpha
    x = (diff * irms) >> 6
    cdf = cfg["cdf"]
    if x >= 256:
        return cdf[16], side, alpha
    s, u = x >> 4, x & 15
    return cdf[s] + (((cdf[s + 1] - cdf[s]) * u) >> 4), side, alpha


def model_region(ch_recs, ne_recs, cfg, region):
    """Expected neutral records and per-neutral details for directed checks."""
    chs = [unpack(rec, CH_FIELDS) for rec in ch_recs]
    out = []
    info = []
    for rec in ne_recs:
        n = unpack(rec, NE_FIELDS)
        if not n["valid"]:
            out.append(rec)
            info.append(None)
            continue
        acc = neighbour_sum(n, chs, cfg)
        w, side, alpha = weight(n, acc, cfg, region)
        out.append(pack({"pt": (n["pt"] * w) >> 8, "weight": w}, NE_FIELDS, NE_W, rec))
        info.append({"acc": acc, "w": w, "side": side, "alpha": alpha})
    return out, info


# =============================================================================
# Driver and monitor
# =============================================================================
class Region:
    def __init__(self, ch, ne, cfg, region, epoch, rng, other_cfg=None, event=0):
        self.ch = ch + [empty_charged()] * (NCH - len(ch))
        self.ne = ne + [empty_neutral()] * (NNE - len(ne))
        self.cfg = cfg
        self.region = region
        self.tag = (epoch << EPOCH_BIT) | (event & ((1 << EPOCH_BIT) - 1))
        own = pack_cfg(cfg, rng)
        other = pack_cfg(other_cfg or random_cfg(rng), rng)
        self.banks = (other, own) if epoch else (own, other)
        self.expect, self.info = model_region(self.ch, self.ne, cfg, region)


def drive_idle(dut, rng):
    """Inputs outside a start cycle carry noise, which the unit must not capture."""
    dut.puppi_start.value = 0
    dut.puppi_region.value = rng.getrandbits(3)
    dut.puppi_tag.value = rng.getrandbits(TAG_W)
    dut.va_ch.value = rng.getrandbits(NCH * CH_W)
    dut.va_ne.value = rng.getrandbits(NNE * NE_W)
    dut.cfg_bank0.value = rng.getrandbits(CFG_W)
    dut.cfg_bank1.value = rng.getrandbits(CFG_W)


def drive_region(dut, region):
    dut.puppi_start.value = 1
    dut.puppi_region.value = region.region
    dut.puppi_tag.value = region.tag
    dut.va_ch.value = bus(region.ch, CH_W)
    dut.va_ne.value = bus(region.ne, NE_W)
    dut.cfg_bank0.value = region.banks[0]
    dut.cfg_bank1.value = region.banks[1]


def compare(region, got_region, got_tag, got_ch, got_ne, label):
    errors = []
    if got_region != region.region:
        errors.append(f"{label}: pp_region {got_region} != {region.region}")
    if got_tag != region.tag:
        errors.append(f"{label}: pp_tag {got_tag:#x} != {region.tag:#x}")
    for index, want in enumerate(region.ch):
        got = (got_ch >> (index * CH_W)) & ((1 << CH_W) - 1)
        if got != want:
            errors.append(f"{label}: charged {index} {unpack(got, CH_FIELDS)} != {unpack(want, CH_FIELDS)}")
    for index, want in enumerate(region.expect):
        got = (got_ne >> (index * NE_W)) & ((1 << NE_W) - 1)
        if got != want:
            errors.append(f"{label}: neutral {index} {unpack(got, NE_FIELDS)} != "
                          f"{unpack(want, NE_FIELDS)} ({region.info[index]})")
    return errors


async def start(dut, seed):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    drive_idle(dut, rng)
    for _ in range(4):
        await FallingEdge(dut.clk)
        drive_idle(dut, rng)
    dut.rst_n.value = 1
    return rng


async def run(dut, rng, schedule, resets=(), tail=LATENCY + 4):
    """schedule maps a cycle to a Region; resets lists the cycles with rst_n low.

    Returns the number of regions checked. Every pp_valid is matched against
    the region started LATENCY cycles earlier, and a region whose window saw a
    reset must produce nothing.
    """
    errors = []
    last = max(list(schedule) + list(resets)) + tail
    seen = set()
    for cycle in range(last + 1):
        await FallingEdge(dut.clk)
        if dut.pp_valid.value == 1:
            origin = cycle - LATENCY
            region = schedule.get(origin)
            survived = not any(origin <= r < cycle for r in resets)
            if region is None or not survived:
                errors.append(f"cycle {cycle}: pp_valid without a live region")
            else:
                seen.add(origin)
                errors += compare(region, int(dut.pp_region.value), int(dut.pp_tag.value),
                                  dut.pp_ch.value.to_unsigned(), dut.pp_ne.value.to_unsigned(),
                                  f"region started on cycle {origin}")
        dut.rst_n.value = 0 if cycle in resets else 1
        if cycle in schedule:
            drive_region(dut, schedule[cycle])
        else:
            drive_idle(dut, rng)
    for origin in schedule:
        survived = not any(origin <= r < origin + LATENCY for r in resets)
        if survived and origin not in seen:
            errors.append(f"region started on cycle {origin}: no pp_valid")
    for line in errors[:30]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"
    return len(seen)


def isolated_sites():
    """Neutral positions far enough apart that no cone reaches a neighbour site."""
    return [(eta, phi) for eta in (-350, -210, -70, 70, 210, 350) for phi in (-140, 0, 140)]


# =============================================================================
# Directed tests
# =============================================================================
@cocotb.test()
async def no_neighbour(dut):
    """Neutrals with nothing in the cone, or only off-vertex or zero-pT neighbours."""
    rng = await start(dut, 11)
    cfg = default_cfg()
    sites = isolated_sites()
    ne = [neutral(200, eta, phi, rng=rng) for eta, phi in sites[:6]]
    ch = [
        charged(400, sites[1][0] + 5, sites[1][1], vtx=0, rng=rng),
        charged(400, sites[1][0], sites[1][1] + 9, vtx=0, rng=rng),
        charged(0, sites[2][0] + 3, sites[2][1], rng=rng),
        charged(300, sites[3][0] + 4, sites[3][1] + 4, valid=0, rng=rng),
        charged(300, sites[4][0] + 65, sites[4][1], rng=rng),
        charged(300, sites[5][0] + 1, sites[5][1], rng=rng),
    ]
    region = Region(ch, ne, cfg, 1, 0, rng)
    for index in range(5):
        assert region.info[index]["acc"] == 0 and region.info[index]["w"] == 0
    assert region.info[5]["acc"] == 0, "dR2 below R_pmin must not count"
    assert await run(dut, rng, {2: region}) == 1


@cocotb.test()
async def cone_edges(dut):
    """Neighbours exactly at R_pmin and R_pmax count, one step outside does not."""
    rng = await start(dut, 12)
    cfg = default_cfg()
    cfg.update({"r_pmin": 3, "r_pmax": 40, "c_med": -2048, "f_med": -2048})
    sites = isolated_sites()
    # (deta, dphi): 9 = R_pmin^2 in, 8 out, 1600 = R_pmax^2 in, 1601 out
    offsets = [(3, 0), (2, 2), (40, 0), (40, 1), (0, 3), (24, 32), (0, 41)]
    inside = [True, False, True, False, True, True, False]
    ne = [neutral(300, eta, phi, rng=rng) for eta, phi in sites[:len(offsets)]]
    ch = [charged(120, eta + de, phi + dp, rng=rng)
          for (eta, phi), (de, dp) in zip(sites, offsets)]
    region = Region(ch, ne, cfg, 4, 1, rng)
    for index, want in enumerate(inside):
        assert (region.info[index]["acc"] > 0) == want, (index, region.info[index])
    assert await run(dut, rng, {3: region}) == 1


@cocotb.test()
async def zero_distance(dut):
    """A charged candidate on top of the neutral is excluded by R_pmin >= 1."""
    rng = await start(dut, 13)
    cfg = default_cfg()
    cfg["r_pmin"] = 1
    ne = [neutral(500, 10, 20, rng=rng), neutral(500, 200, -100, rng=rng)]
    ch = [charged(800, 10, 20, rng=rng), charged(800, 201, -100, rng=rng)]
    region = Region(ch, ne, cfg, 0, 0, rng)
    assert region.info[0]["acc"] == 0
    assert region.info[1]["acc"] > 0
    assert await run(dut, rng, {5: region}) == 1


@cocotb.test()
async def saturation(dut):
    """Terms and the accumulator saturate at 2^36 - 1."""
    rng = await start(dut, 14)
    cfg = default_cfg()
    # MED just below the largest alpha, so a saturated sum still shows in the weight
    cfg.update({"r_pmin": 1, "c_med": 1430, "c_irms": 64, "f_med": 1430, "f_irms": 64})
    ne = [neutral(16383, 0, 0, rng=rng), neutral(9000, 100, 100, rng=rng),
          neutral(3000, -200, -100, rng=rng)]
    ch = [charged(16383, 1, 0, rng=rng), charged(16383, 0, 1, rng=rng),
          charged(16383, -1, 0, rng=rng), charged(16383, 0, -1, rng=rng),
          charged(2000, 101, 100, rng=rng),
          charged(16383, -199, -100, rng=rng)]
    region = Region(ch, ne, cfg, 2, 0, rng)
    assert region.info[0]["acc"] == ACC_MAX
    # a single term that saturates on its own
    assert region.info[2]["acc"] == ACC_MAX and 0 < region.info[2]["w"] < 255
    assert region.info[1]["acc"] < ACC_MAX
    assert await run(dut, rng, {1: region}) == 1


def probe_alpha(ne, ch, cfg, region):
    info = model_region(ch + [0] * (NCH - len(ch)), ne + [0] * (NNE - len(ne)), cfg, region)[1]
    return info[0]["alpha"]


@cocotb.test()
async def weight_segments(dut):
    """diff of 0 and 1, x of 255 and 256 and beyond, and interpolation inside."""
    rng = await start(dut, 15)
    schedule = {}
    ne = [neutral(1000, 30, -40, rng=rng)]
    ch = [charged(90, 42, -35, rng=rng), charged(60, 20, -60, rng=rng)]
    base = default_cfg()
    base["c_irms"] = base["f_irms"] = 64
    base["c_med"] = base["f_med"] = -2048
    alpha = probe_alpha(ne, ch, base, 3)
    cases = [(alpha, 0), (alpha - 1, None), (alpha - 255, None), (alpha - 256, base["cdf"][16]),
             (alpha - 100, None), (alpha - 600, base["cdf"][16]), (alpha + 50, 0)]
    cycle = 2
    for med, want in cases:
        cfg = dict(base, c_med=med, f_med=med)
        region = Region(ch, ne, cfg, 3, cycle % 2, rng)
        if want is not None:
            assert region.info[0]["w"] == want, (med, region.info[0])
        else:
            assert 0 < region.info[0]["w"], (med, region.info[0])
        schedule[cycle] = region
        cycle += REGION_CYC
    assert await run(dut, rng, schedule) == len(cases)


@cocotb.test()
async def pt_cut(dut):
    """A neutral just below PTCUT gets weight 0, one at PTCUT is weighted."""
    rng = await start(dut, 16)
    cfg = default_cfg()
    cfg.update({"c_ptcut": 40, "c_med": -2048, "c_irms": 200, "eta_fwd": 2047})
    ne = [neutral(39, 0, 0, rng=rng), neutral(40, 200, 0, rng=rng)]
    ch = [charged(300, 10, 5, rng=rng), charged(300, 210, 5, rng=rng)]
    region = Region(ch, ne, cfg, 1, 1, rng)
    assert region.info[0]["w"] == 0 and region.info[0]["acc"] > 0
    assert region.info[1]["w"] > 0
    assert await run(dut, rng, {4: region}) == 1


@cocotb.test()
async def forward_boundary(dut):
    """Neutrals either side of ETA_FWD in both region rows use different sets."""
    rng = await start(dut, 17)
    cfg = default_cfg()
    cfg.update({"eta_fwd": 500, "c_med": -2048, "c_irms": 255, "c_ptcut": 2,
                "f_med": 2047, "f_irms": 10, "f_ptcut": 8})
    schedule = {}
    cycle = 3
    for region_index, sides in ((0, (-211, -212)), (3, (211, 212)), (1, (-211, -212)),
                                (5, (211, 212))):
        ne = [neutral(1200, sides[0], 0, rng=rng), neutral(1200, sides[1], 100, rng=rng),
              neutral(1200, -sides[1], -100, rng=rng)]
        ch = [charged(200, sides[0] + 6, 3, rng=rng), charged(200, sides[1] - 6, 103, rng=rng),
              charged(200, -sides[1] + 5, -97, rng=rng)]
        region = Region(ch, ne, cfg, region_index, region_index % 2, rng)
        assert region.info[0]["side"] == "c_" and region.info[0]["w"] > 0
        assert region.info[1]["side"] == "f_" and region.info[1]["w"] == 0
        assert region.info[2]["side"] == "c_"
        schedule[cycle] = region
        cycle += REGION_CYC
    assert await run(dut, rng, schedule) == 4


# =============================================================================
# Random regions
# =============================================================================
def random_region(rng, region_index, event, cfg, other):
    """Pile-up-like region: a few jet cores with soft particles around them."""
    centres = [(rng.randint(-330, 330), rng.randint(-140, 140)) for _ in range(rng.randint(1, 4))]

    def position(spread):
        eta, phi = rng.choice(centres)
        eta = max(-512, min(511, int(rng.gauss(eta, spread))))
        phi = max(-512, min(511, int(rng.gauss(phi, spread))))
        return eta, phi

    def pt():
        roll = rng.random()
        if roll < 0.05:
            return 0
        if roll < 0.1:
            return rng.randint(4000, 16383)
        return min(16383, int(rng.expovariate(1 / 40.0)))

    ch = []
    for _ in range(rng.randint(0, NCH)):
        eta, phi = position(rng.choice([8, 25, 60]))
        ch.append(charged(pt(), eta, phi, vtx=int(rng.random() < 0.7),
                          valid=int(rng.random() < 0.95), rng=rng))
    ne = []
    for _ in range(rng.randint(0, NNE)):
        eta, phi = position(rng.choice([8, 25, 60]))
        ne.append(neutral(pt(), eta, phi, valid=int(rng.random() < 0.9), rng=rng))
    ch = [rec if unpack(rec, CH_FIELDS)["valid"] else rng.getrandbits(CH_W) & ~(1 << D["TQ_CH_VALID"])
          for rec in ch]
    ne = [rec if unpack(rec, NE_FIELDS)["valid"] else rng.getrandbits(NE_W) & ~(1 << D["TQ_NE_VALID"])
          for rec in ne]
    epoch = rng.getrandbits(1)
    return Region(ch, ne, cfg, region_index, epoch, rng, other_cfg=other, event=event)


@cocotb.test()
async def random_back_to_back(dut):
    """Full random regions every 8 cycles, with new random banks on every region."""
    rng = await start(dut, 21)
    schedule = {}
    cycle = 2
    events = 12
    for event in range(events):
        for region_index in range(D["TQ_NREG"]):
            schedule[cycle] = random_region(rng, region_index, event, random_cfg(rng), random_cfg(rng))
            cycle += REGION_CYC
    weights = [i["w"] for r in schedule.values() for i in r.info if i]
    dut._log.info(f"{len(weights)} valid neutrals, {sum(1 for w in weights if w)} weighted, "
                  f"{sum(1 for w in weights if 0 < w < 255)} interpolated")
    assert await run(dut, rng, schedule) == events * D["TQ_NREG"]


@cocotb.test()
async def random_full(dut):
    """22 charged and 27 neutrals in every region, default and random banks."""
    rng = await start(dut, 22)
    schedule = {}
    cycle = 1
    for event in range(4):
        for region_index in range(D["TQ_NREG"]):
            cfg = default_cfg() if event % 2 == 0 else random_cfg(rng)
            sites = [(rng.randint(-120, 120), rng.randint(-60, 60)) for _ in range(NCH + NNE)]
            ch = [charged(rng.randint(1, 2000), eta, phi, vtx=int(rng.random() < 0.8), rng=rng)
                  for eta, phi in sites[:NCH]]
            ne = [neutral(rng.randint(1, 3000), eta, phi, rng=rng) for eta, phi in sites[NCH:]]
            region = Region(ch, ne, cfg, region_index, rng.getrandbits(1), rng, event=event)
            schedule[cycle] = region
            cycle += REGION_CYC
    assert await run(dut, rng, schedule) == 24


@cocotb.test()
async def reset_mid_traffic(dut):
    """Regions cut by rst_n vanish; a region started right after reset is whole."""
    rng = await start(dut, 23)
    schedule = {}
    resets = [60, 61, 62]
    # regions from cycles 2 to 18 finish before the reset, 26 to 58 are cut
    starts = list(range(2, resets[0], REGION_CYC))
    # the first cycle after reset, then the usual spacing
    starts += list(range(resets[-1] + 1, resets[-1] + 1 + 12 * REGION_CYC, REGION_CYC))
    for index, cycle in enumerate(starts):
        schedule[cycle] = random_region(rng, index % D["TQ_NREG"], index // D["TQ_NREG"],
                                        random_cfg(rng), random_cfg(rng))
    survivors = [c for c in starts if not any(c <= r < c + LATENCY for r in resets)]
    assert resets[-1] + 1 in survivors and len(survivors) == 3 + 12
    assert await run(dut, rng, schedule, resets=resets) == len(survivors)


if __name__ == "__main__":
    sources = tqrun.read_filelist(tqrun.RTL / "tq_puppi.f")
    sources.append(str(tqrun.ROOT / "dv" / "sva" / "tq_puppi_chk.sv"))
    tqrun.run_bench("puppi", "tq_puppi", sources, "tb_puppi", HERE)
