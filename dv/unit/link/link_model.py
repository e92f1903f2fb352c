# =============================================================================
# link_model.py : reference model of the region linking rules
# =============================================================================
"""Bit-accurate model of the tq_link rules of the design specification,
section "tq_link", with the distance of section "Distance"."""

NTRK, NHAD, NEM, NMU = 22, 15, 12, 2
PT_MAX = 16383
DR_CLAMP = 127

ID_CH_HAD, ID_ELECTRON, ID_MUON, ID_NE_HAD, ID_PHOTON = 1, 2, 3, 4, 5


def dr2(a, b):
    deta = min(abs(a["eta"] - b["eta"]), DR_CLAMP)
    dphi = min(abs(a["phi"] - b["phi"]), DR_CLAMP)
    return deta * deta + dphi * dphi


def closest(obj, others, radius):
    """Index of the closest valid entry within the cone, lowest index on a tie."""
    best = None
    best_d = None
    for index, other in enumerate(others):
        if other is None:
            continue
        d = dr2(obj, other)
        if d > radius * radius:
            continue
        if best is None or d < best_d:
            best, best_d = index, d
    return best


def res(table, p):
    return table[min(p >> 6, 15)]


def link_region(trk, had, em, mu, cfg):
    """trk, had, em, mu: lists with a dict per valid entry and None otherwise.
    cfg: dict with r_had, r_em, r_mu, em_thr, res (16 entries).
    Returns (charged, neutral): lists of dicts or None per slot."""
    # step 1, muons
    muon_trk = set()
    for m in mu:
        if m is None:
            continue
        t = closest(m, trk, cfg["r_mu"])
        if t is not None and t not in muon_trk:
            muon_trk.add(t)

    # step 2, links
    e_of = [None] * NTRK
    h_of = [None] * NTRK
    for t, track in enumerate(trk):
        if track is None or t in muon_trk:
            continue
        e_of[t] = closest(track, em, cfg["r_em"])
        h_of[t] = closest(track, had, cfg["r_had"])

    # step 3, electrons
    electron = set()
    consumed = set()
    s_of = {}
    for e in range(NEM):
        s_of[e] = [t for t in range(NTRK) if e_of[t] == e]
        if em[e] is None or not s_of[e]:
            continue
        t_e = s_of[e][0]
        if abs(em[e]["pt"] - trk[t_e]["pt"]) <= res(cfg["res"], trk[t_e]["pt"]):
            electron.add(t_e)
            consumed.add(e)

    # step 4, EM energy
    merged = {h: [] for h in range(NHAD)}
    photon = [None] * NEM
    for e in range(NEM):
        if em[e] is None or e in consumed:
            continue
        members = s_of[e]
        if members and h_of[members[0]] is not None:
            merged[h_of[members[0]]].append(e)
            continue
        rem = em[e]["pt"] - sum(trk[t]["pt"] for t in members if h_of[t] is None)
        if rem > cfg["em_thr"]:
            photon[e] = rem

    # step 5, hadronic clusters
    neutral_had = [None] * NHAD
    for h in range(NHAD):
        if had[h] is None:
            continue
        tracks = [t for t in range(NTRK)
                  if h_of[t] == h and t not in muon_trk and t not in electron]
        energy = had[h]["pt"] + sum(em[e]["pt"] for e in merged[h])
        total = sum(trk[t]["pt"] for t in tracks)
        rem = energy - total
        if rem > res(cfg["res"], total):
            neutral_had[h] = min(rem, PT_MAX)

    # step 6, output
    charged = []
    for t, track in enumerate(trk):
        if track is None:
            charged.append(None)
            continue
        if t in muon_trk:
            ident = ID_MUON
        elif t in electron:
            ident = ID_ELECTRON
        else:
            ident = ID_CH_HAD
        charged.append(dict(pt=track["pt"], eta=track["eta"], phi=track["phi"],
                            z0=track["z0"], core=track["core"], id=ident))
    neutral = []
    for h in range(NHAD):
        if neutral_had[h] is None:
            neutral.append(None)
        else:
            neutral.append(dict(pt=neutral_had[h], eta=had[h]["eta"], phi=had[h]["phi"],
                                core=had[h]["core"], id=ID_NE_HAD))
    for e in range(NEM):
        if photon[e] is None:
            neutral.append(None)
        else:
            neutral.append(dict(pt=photon[e], eta=em[e]["eta"], phi=em[e]["phi"],
                                core=em[e]["core"], id=ID_PHOTON))
    return charged, neutral
