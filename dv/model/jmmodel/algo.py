# =============================================================================
# algo.py : seeded cones, ranking and missing energy of one event
# =============================================================================
import math

from . import words
from .config import (ANGLE_FRAC, ATAN_TABLE, CORDIC_GAIN, CORDIC_N, FINE_SHIFT, GAIN_SHIFT,
                     NCAND_FRAME, NJET_FRAME, NRANK_FRAME, PHI_HALF, PHI_PERIOD, PHI_QUARTER,
                     SIN_TABLE, TRIG_SHIFT, as_config)

JPT_MAX = 65535
S16_MIN = -32768
S16_MAX = 32767
SUMET_MAX = 65535
MET_MAX = 65535
DR_CLAMP = 128


def wrap(x):
    return ((x + PHI_HALF) % PHI_PERIOD) - PHI_HALF


def sats16(x):
    return min(max(x, S16_MIN), S16_MAX)


# -----------------------------------------------------------------------------
# Candidates
# -----------------------------------------------------------------------------
def decode(cands, cfg, nrank=NRANK_FRAME):
    """Slots by fixed index 18r + k, each with pt, eta, phi, weight, rank and c."""
    cfg = as_config(cfg)
    cands = list(cands) + [0] * (NCAND_FRAME - len(cands))
    if len(cands) != NCAND_FRAME:
        raise ValueError(f"{len(cands)} candidates, a frame holds {NCAND_FRAME}")
    slots = []
    for index, word in enumerate(cands):
        item = words.decode_cand(word)
        item["index"] = index
        item["rank"] = index % NRANK_FRAME
        used = item["rank"] < nrank
        item["c"] = int(used and item["pt"] != 0 and item["weight"] != 0
                        and abs(item["eta"]) <= cfg.eta_max)
        slots.append(item)
    return slots


def dr2(a, b):
    deta = min(abs(a["eta"] - b["eta"]), DR_CLAMP)
    dphi = min(abs(wrap(a["phi"] - b["phi"])), DR_CLAMP)
    return deta * deta + dphi * dphi


# -----------------------------------------------------------------------------
# Jets
# -----------------------------------------------------------------------------
def cones(slots, cfg, njet=NJET_FRAME):
    """Jets in iteration order and the truncation flag."""
    radius2 = cfg.cone_r * cfg.cone_r
    claimed = [False] * len(slots)
    found = []
    for t in range(njet):
        open_slots = [s for s in slots if s["c"] and not claimed[s["index"]]]
        seed = None
        for s in open_slots:
            if seed is None or s["pt"] > seed["pt"]:
                seed = s
        if seed is None or seed["pt"] < cfg.seed_thr:
            found.append({"iteration": t, "exists": False})
            continue
        members = [s["index"] for s in open_slots if dr2(s, seed) <= radius2]
        for index in members:
            claimed[index] = True
        total = sum(slots[i]["pt"] for i in members)
        found.append({"iteration": t, "exists": True, "seed": seed["index"],
                      "members": members, "sum": total, "pt": min(total, JPT_MAX),
                      "sat": total > JPT_MAX, "eta": seed["eta"], "phi": seed["phi"],
                      "nconst": len(members)})
    trunc = any(s["c"] and not claimed[s["index"]] and s["pt"] >= cfg.seed_thr for s in slots)
    return found, trunc


def rank(found):
    """Jets in output order: existing jets by pT, then iteration."""
    def beats(a, b):
        if a["exists"] != b["exists"]:
            return a["exists"]
        if a["exists"] and a["pt"] != b["pt"]:
            return a["pt"] > b["pt"]
        return a["iteration"] < b["iteration"]

    ranked = [None] * len(found)
    for jet in found:
        position = sum(1 for other in found if other is not jet and beats(other, jet))
        ranked[position] = jet
    return ranked


def jets(cands, cfg=None, nrank=NRANK_FRAME, njet=NJET_FRAME):
    """Seeded-cone jets of one event and the 12 jet words of its output frame."""
    cfg = as_config(cfg)
    slots = decode(cands, cfg, nrank)
    found, trunc = cones(slots, cfg, njet)
    ranked = rank(found)
    out = []
    for q in range(NJET_FRAME):
        jet = ranked[q] if q < len(ranked) else None
        if jet is not None and jet["exists"] and jet["pt"] >= cfg.jet_thr:
            out.append(words.jet_word(jet["pt"], jet["eta"], jet["phi"], jet["nconst"]))
        else:
            out.append(0)
    return {"slots": slots, "jets": found, "ranked": ranked, "trunc": trunc,
            "sat": any(j["exists"] and j["sat"] for j in found), "words": out}


# -----------------------------------------------------------------------------
# Missing energy
# -----------------------------------------------------------------------------
def trig(phi):
    """(C(phi), Sn(phi)) from the quarter-wave table."""
    a = phi % PHI_PERIOD
    q, j = divmod(a, PHI_QUARTER)
    s_j = SIN_TABLE[j]
    s_c = SIN_TABLE[PHI_QUARTER - j]
    return ((s_c, s_j), (-s_j, s_c), (-s_c, -s_j), (s_j, -s_c))[q]


def cordic(fx, fy):
    """(MET, MET_PHI, limited) of the vector (fx, fy) in 1/16 LSB."""
    if fx == 0 and fy == 0:
        return 0, 0, False
    half = PHI_HALF << ANGLE_FRAC
    if fx < 0:
        x, y, z = -fx, -fy, (half if fy >= 0 else -half)
    else:
        x, y, z = fx, fy, 0
    for i in range(CORDIC_N):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN_TABLE[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN_TABLE[i]
    mag = (x * CORDIC_GAIN + (1 << (GAIN_SHIFT - 1))) >> GAIN_SHIFT
    angle = (z + (1 << (ANGLE_FRAC - 1))) >> ANGLE_FRAC
    if angle >= PHI_HALF:
        angle -= PHI_PERIOD
    if angle < -PHI_HALF:
        angle += PHI_PERIOD
    return min(mag, MET_MAX), angle, mag > MET_MAX


def met(cands, cfg=None, nrank=NRANK_FRAME, mode="bit"):
    """Missing-energy results of one event and its two output words.

    mode "float" gives px, py, MET and MET_PHI from double-precision sums,
    rounded and limited to the output fields, for comparison only.
    """
    cfg = as_config(cfg)
    slots = decode(cands, cfg, nrank)
    used = [s for s in slots if s["c"]]
    ax = ay = et = 0
    for s in used:
        c, sn = trig(s["phi"])
        ax += s["pt"] * c
        ay += s["pt"] * sn
        et += s["pt"]
    out = {"ax": ax, "ay": ay, "et": et, "sumet": min(et, SUMET_MAX), "mode": mode}
    if mode == "bit":
        raw_x = (ax + (1 << (TRIG_SHIFT - 1))) >> TRIG_SHIFT
        raw_y = (ay + (1 << (TRIG_SHIFT - 1))) >> TRIG_SHIFT
        fx = (1024 - ax) >> FINE_SHIFT
        fy = (1024 - ay) >> FINE_SHIFT
        mag, angle, mag_sat = cordic(fx, fy)
        out.update(fx=fx, fy=fy)
    elif mode == "float":
        fsx, fsy = float_sums(used)
        raw_x = math.floor(fsx + 0.5)
        raw_y = math.floor(fsy + 0.5)
        magnitude, angle_f = polar(fsx, fsy)
        mag = min(math.floor(magnitude + 0.5), MET_MAX)
        mag_sat = magnitude > MET_MAX
        angle = math.floor(angle_f + 0.5)
        if angle >= PHI_HALF:
            angle -= PHI_PERIOD
        out.update(float_x=fsx, float_y=fsy, float_met=magnitude, float_phi=angle_f)
    else:
        raise ValueError(mode)
    px, py = sats16(raw_x), sats16(raw_y)
    sat = px != raw_x or py != raw_y or et > SUMET_MAX or mag_sat
    out.update(px=px, py=py, met=mag, met_phi=angle, sat=sat,
               words=[words.pxy_word(px, py), words.met_word(mag, angle, out["sumet"])])
    return out


def float_sums(slots):
    sx = sum(s["pt"] * math.cos(s["phi"] * math.pi / PHI_HALF) for s in slots)
    sy = sum(s["pt"] * math.sin(s["phi"] * math.pi / PHI_HALF) for s in slots)
    return sx, sy


def polar(sx, sy):
    """Magnitude and angle in phi LSB, in (-720, 720], of (-sx, -sy)."""
    if sx == 0 and sy == 0:
        return 0.0, 0.0
    return math.hypot(sx, sy), math.atan2(-sy, -sx) * PHI_HALF / math.pi


def met_double(cands, eta_max, nrank=NRANK_FRAME):
    """(magnitude, angle in phi LSB) of the missing energy in double precision."""
    slots = decode(cands, as_config({"eta_max": eta_max}), nrank)
    return polar(*float_sums([s for s in slots if s["c"]]))
