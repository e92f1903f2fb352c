# =============================================================================
# algo.py : region linking, PUPPI and output ranking
# =============================================================================
import math

from . import geom
from .config import FULL, LOG2, NOUT, RECIP
from .words import (ID_CH_HAD, ID_ELECTRON, ID_MUON, ID_NE_HAD, ID_PHOTON, PT_MAX)

# full-size build
NTRK = FULL.ntrk
NHAD = FULL.nhad
NEM = FULL.nem
NMU = FULL.nmu
NNE = FULL.nne
CAPACITY = FULL.capacity
ACC_MAX = (1 << 36) - 1


def msb(value):
    return value.bit_length() - 1


def _closest(obj, others, radius):
    """Index of the closest object within the cone, lowest index on a tie, or None."""
    limit = radius * radius
    best = None
    best_d = None
    for index, other in enumerate(others):
        d = geom.dr2(obj["eta"], obj["phi"], other["eta"], other["phi"])
        if d > limit:
            continue
        if best_d is None or d < best_d:
            best = index
            best_d = d
    return best


def res_lookup(cfg, pt):
    return cfg.res[min(pt >> 6, 15)]


# -----------------------------------------------------------------------------
# Linking
# -----------------------------------------------------------------------------
def link_region(trk, had, em, mu, cfg, sizes=FULL):
    """Charged candidates (one per track) and the neutral slots of one region.

    trk, had, em and mu are the region's lists after truncation, each entry a
    dict with pt, eta, phi (region-local), core and, for tracks, z0.
    """
    ntrk = len(trk)
    for kind, items in (("trk", trk), ("had", had), ("em", em), ("mu", mu)):
        if len(items) > sizes.capacity[kind]:
            raise ValueError(f"{len(items)} {kind} entries, capacity {sizes.capacity[kind]}")

    # muons, the lower index keeping a shared track
    muon_track = [None] * len(mu)
    for m, muon in enumerate(mu):
        track = _closest(muon, trk, cfg.r_mu)
        if track not in muon_track:
            muon_track[m] = track
    is_muon = [False] * ntrk
    for t in muon_track:
        if t is not None:
            is_muon[t] = True

    # track links
    em_of = [None] * ntrk
    had_of = [None] * ntrk
    for t, track in enumerate(trk):
        if is_muon[t]:
            continue
        em_of[t] = _closest(track, em, cfg.r_em)
        had_of[t] = _closest(track, had, cfg.r_had)

    # electrons
    members = [[] for _ in em]
    for t in range(ntrk):
        if not is_muon[t] and em_of[t] is not None:
            members[em_of[t]].append(t)
    is_electron = [False] * ntrk
    consumed = [False] * len(em)
    for e, cluster in enumerate(em):
        if not members[e]:
            continue
        lead = members[e][0]
        if abs(cluster["pt"] - trk[lead]["pt"]) <= res_lookup(cfg, trk[lead]["pt"]):
            is_electron[lead] = True
            consumed[e] = True

    # EM energy
    merged = [0] * len(had)
    photon = [None] * len(em)
    for e, cluster in enumerate(em):
        if consumed[e]:
            continue
        if members[e] and had_of[members[e][0]] is not None:
            merged[had_of[members[e][0]]] += cluster["pt"]
            continue
        unlinked = sum(trk[t]["pt"] for t in members[e] if had_of[t] is None)
        rem = cluster["pt"] - unlinked
        if rem > cfg.em_thr:
            photon[e] = rem

    # hadronic clusters
    neutral_had = [None] * len(had)
    for h, cluster in enumerate(had):
        energy = cluster["pt"] + merged[h]
        tracks = sum(trk[t]["pt"] for t in range(ntrk)
                     if had_of[t] == h and not is_muon[t] and not is_electron[t])
        rem = energy - tracks
        if rem > res_lookup(cfg, tracks):
            neutral_had[h] = min(rem, PT_MAX)

    # output
    charged = []
    for t, track in enumerate(trk):
        pid = ID_MUON if is_muon[t] else ID_ELECTRON if is_electron[t] else ID_CH_HAD
        charged.append({"index": t, "pt": track["pt"], "eta": track["eta"], "phi": track["phi"],
                        "z0": track["z0"], "core": track["core"], "id": pid, "vtx": 0})
    neutral = [None] * sizes.nne
    for h, pt in enumerate(neutral_had):
        if pt is not None:
            neutral[h] = {"slot": h, "pt": pt, "eta": had[h]["eta"], "phi": had[h]["phi"],
                          "core": had[h]["core"], "id": ID_NE_HAD, "weight": 0}
    for e, pt in enumerate(photon):
        if pt is not None:
            neutral[sizes.nhad + e] = {"slot": sizes.nhad + e, "pt": pt, "eta": em[e]["eta"],
                                 "phi": em[e]["phi"], "core": em[e]["core"],
                                 "id": ID_PHOTON, "weight": 0}
    links = {"muon_track": muon_track, "em_of": em_of, "had_of": had_of,
             "electron": is_electron, "merged": merged}
    return charged, neutral, links


# -----------------------------------------------------------------------------
# Vertex association
# -----------------------------------------------------------------------------
def associate(charged, z0, cfg):
    for cand in charged:
        cand["vtx"] = 1 if abs(cand["z0"] - z0) <= cfg.z0_win else 0


# -----------------------------------------------------------------------------
# PUPPI
# -----------------------------------------------------------------------------
def charged_terms(charged):
    """Per charged candidate (e_q, m_q, q) of the vertex-associated ones with q > 0."""
    out = []
    for cand in charged:
        if not cand["vtx"]:
            continue
        q = cand["pt"] * cand["pt"]
        if q == 0:
            continue
        e_q = msb(q)
        m_q = (q << (27 - e_q)) >> 20
        out.append((cand["eta"], cand["phi"], e_q, m_q, q))
    return out


def pair_term(e_q, m_q, d):
    e_d = msb(d)
    shift = 13 - e_d
    scaled = d << shift if shift >= 0 else d >> -shift
    f = (scaled >> 7) & 63
    product = m_q * RECIP[f]
    sh = e_q - e_d - 3
    term = product << sh if sh >= 0 else product >> -sh
    return min(term, ACC_MAX)


def params(cfg, region, leta):
    i = region // 3
    if abs(leta + geom.ETA_CTR[i]) >= cfg.eta_fwd:
        return cfg.f_med, cfg.f_irms, cfg.f_ptcut, True
    return cfg.c_med, cfg.c_irms, cfg.c_ptcut, False


def weight_from_acc(acc, med, irms, cdf):
    k = msb(acc)
    j = ((acc << (35 - k)) >> 29) & 63
    alpha = ((k - 12) << 6) + LOG2[j]
    diff = alpha - med
    if diff <= 0:
        return 0, alpha, 0
    x = (diff * irms) >> 6
    if x >= 256:
        return cdf[16], alpha, x
    s = x >> 4
    u = x & 15
    return cdf[s] + (((cdf[s + 1] - cdf[s]) * u) >> 4), alpha, x


def weight_float(total, med, irms):
    alpha = math.log2(total)
    x = (alpha - med / 64.0) * irms / 64.0
    if x <= 0:
        return 0.0
    return math.erf(x / math.sqrt(2.0))


def puppi_region(neutral, charged, cfg, region, mode="bit"):
    """Weights every valid neutral in place; returns per-slot detail records."""
    terms = charged_terms(charged)
    rmin2 = cfg.r_pmin * cfg.r_pmin
    rmax2 = cfg.r_pmax * cfg.r_pmax
    detail = [None] * len(neutral)
    for slot, cand in enumerate(neutral):
        if cand is None:
            continue
        acc = 0
        exact = 0.0
        pairs = 0
        for eta, phi, e_q, m_q, q in terms:
            d = geom.dr2(cand["eta"], cand["phi"], eta, phi)
            if d < rmin2 or d > rmax2:
                continue
            acc = min(acc + pair_term(e_q, m_q, d), ACC_MAX)
            exact += q / d
            pairs += 1
        med, irms, ptcut, forward = params(cfg, region, cand["eta"])
        residual = cand["pt"]
        if acc == 0 or residual < ptcut:
            weight, alpha, x = 0, None, 0
        else:
            weight, alpha, x = weight_from_acc(acc, med, irms, cfg.cdf)
        if pairs == 0 or residual < ptcut:
            weight_f = 0.0
        else:
            weight_f = weight_float(exact, med, irms)
        if mode == "float":
            w_out = min(255, int(math.floor(weight_f * 256.0 + 0.5)))
            pt_out = int(math.floor(residual * weight_f))
        else:
            w_out = weight
            pt_out = (residual * weight) >> 8
        cand["residual"] = residual
        cand["pt"] = pt_out
        cand["weight"] = w_out
        detail[slot] = {"residual": residual, "acc": acc, "alpha": alpha, "x": x,
                        "pairs": pairs, "sum": exact, "forward": forward,
                        "weight": weight, "weight_bit": weight / 256.0,
                        "weight_float": weight_f,
                        "trivial": acc == 0 or residual < ptcut}
    return detail


# -----------------------------------------------------------------------------
# Output ranking
# -----------------------------------------------------------------------------
def rank_region(charged, neutral, sizes=FULL):
    """Ranked core candidates (at most 18) and the truncated count."""
    cands = []
    for cand in charged:
        if cand["core"]:
            cands.append((-cand["pt"], cand["index"], cand))
    for slot, cand in enumerate(neutral):
        if cand is not None and cand["core"] and cand["pt"] > 0:
            cands.append((-cand["pt"], sizes.nch + slot, cand))
    cands.sort(key=lambda item: (item[0], item[1]))
    ranked = [item[2] for item in cands[:NOUT]]
    return ranked, max(0, len(cands) - NOUT)
