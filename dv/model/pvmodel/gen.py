# =============================================================================
# gen.py : tq_pvfind event generator and link framing
# =============================================================================
"""Track events with a true vertex for every track.

Units follow the track word: pT in 0.25 GeV, eta and phi in pi/720, z0 in
track z0 LSB. Every event has one primary vertex, with z0 normal of width
60, and a Poisson number of pile-up vertices (mean n_pu), with z0 normal of
width 100. The primary vertex gives 2 + Poisson(6) hard tracks (pT 2 GeV
plus an exponential of mean 8 GeV) and, like every pile-up vertex, a
Poisson(3) number of soft tracks (pT 1 GeV plus an exponential of mean
1.5 GeV). Track z0 is the vertex z0 smeared by a normal of width z0_res,
eta is uniform within 600 (so a few tracks fail the default ETA_MAX of
550) and phi uniform within 100. Tracks are dealt to the three links at
random, at most 47 a link, the softest being left out. With full set, soft
pile-up tracks are added until every link carries 47.

Every track dict holds pt, eta, phi, z0, vertex (0 for the primary, k for
the k-th pile-up vertex) and true_z0.
"""
import dataclasses

import numpy as np

from tqmodel import trace as pfc_trace

from .config import MAX_BEATS, NLINK

PT_LIMIT = (1 << 14) - 1
Z0_LIMIT = 511


@dataclasses.dataclass
class GenEvent:
    pv_z0: int
    links: list
    n_pu: int = 0

    @property
    def tracks(self):
        return [t for link in self.links for t in link]


class EventGen:
    def __init__(self, seed=0, n_pu=40, z0_res=3.0, full=False):
        self.rng = np.random.default_rng(seed)
        self.n_pu = n_pu
        self.z0_res = z0_res
        self.full = full

    def _tracks(self, count, vertex, z0, pt_base, pt_mean):
        rng = self.rng
        out = []
        for _ in range(int(count)):
            pt = min(PT_LIMIT, int(4 * (pt_base + rng.exponential(pt_mean))))
            smeared = int(np.clip(round(z0 + rng.normal(0.0, self.z0_res)), -512, Z0_LIMIT))
            out.append({"pt": pt, "eta": int(rng.integers(-600, 601)),
                        "phi": int(rng.integers(-100, 101)), "z0": smeared,
                        "vertex": vertex, "true_z0": z0})
        return out

    def _pileup(self, vertex):
        z0 = float(np.clip(self.rng.normal(0.0, 100.0), -500, 500))
        return self._tracks(self.rng.poisson(3.0), vertex, z0, 1.0, 1.5)

    def event(self):
        rng = self.rng
        pv_z0 = float(np.clip(rng.normal(0.0, 60.0), -480, 480))
        tracks = self._tracks(2 + rng.poisson(6.0), 0, pv_z0, 2.0, 8.0)
        tracks += self._tracks(rng.poisson(3.0), 0, pv_z0, 1.0, 1.5)
        n_pu = int(rng.poisson(self.n_pu))
        for vertex in range(1, n_pu + 1):
            tracks += self._pileup(vertex)
        capacity = NLINK * MAX_BEATS
        while self.full and len(tracks) < capacity:
            n_pu += 1
            tracks += self._pileup(n_pu)
        tracks.sort(key=lambda t: -t["pt"])
        tracks = tracks[:capacity]
        order = rng.permutation(len(tracks))
        links = [[] for _ in range(NLINK)]
        for index in order:
            open_links = [k for k in range(NLINK) if len(links[k]) < MAX_BEATS]
            links[int(rng.choice(open_links))].append(tracks[int(index)])
        return GenEvent(int(round(pv_z0)), links, n_pu)

    def events(self, count):
        return [self.event() for _ in range(count)]


# -----------------------------------------------------------------------------
# Link framing
# -----------------------------------------------------------------------------
FAULTS = pfc_trace.FAULTS


def track(pt, eta=0, z0=0, phi=0, cycle=None):
    out = {"pt": int(pt), "eta": int(eta), "phi": int(phi), "z0": int(z0)}
    if cycle is not None:
        out["cycle"] = int(cycle)
    return out


def frame_beats(links, bx, orbit, faults=None, rng=None):
    """Beats of one event on the three links, {port cycle: (tdata, tlast, tuser)} each.

    Tracks without a cycle are placed in order on cycles 1 onwards, or on
    random cycles within 1 to 47 when rng is given. faults maps a link to one
    of tq_pfc's trace faults (FAULTS).
    """
    faults = faults or {}
    out = []
    for link in range(NLINK):
        items = [dict(t, phi=t.get("phi", 0)) for t in links[link]]
        out.append(pfc_trace._link_beats(items, (bx, orbit), faults.get(link), rng))
    return out
