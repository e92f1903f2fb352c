# =============================================================================
# gen.py : candidate frames for tq_jetmet
# =============================================================================
"""Candidate sets and frame sequences for tq_jetmet.

Candidate sets are lists of 108 words by fixed index 18r + k. The physics
frames come from the tarqeq-pfc generator and model (hard jets over Poisson
pile-up), so they are exactly what tq_pfc sends. The other generators place
candidates directly: region r covers the sector cell of row r / 3 (eta below
or above 0) and column r mod 3 (phi -240 to -80, -80 to 80, 80 to 240 around
the sector centre), and each region's candidates are pT-sorted, as tq_pfc
sends them.
"""
import pathlib
import sys

import numpy as np

from . import words
from .config import BX_MOD, BX_STEP, NCAND_FRAME, NRANK_FRAME, NREG
from .words import frame_from_candidates

GEV = 4
SECTOR_ETA = 576
COLUMN_PHI = 160
SEED_SPACING = 150
ETA_CONTRIB = 550


def wrap(phi):
    return ((int(phi) + 720) % 1440) - 720


# -----------------------------------------------------------------------------
# Frame sequences
# -----------------------------------------------------------------------------
def header_fields(count, bx0=0, orbit_len=594, start_pos=0):
    """(bx, orbit) of count consecutive events as the block's counters run them."""
    out = []
    pos = start_pos
    bx = (bx0 + BX_STEP * start_pos) % BX_MOD
    for _ in range(count):
        out.append((bx, 1 if pos == 0 else 0))
        pos += 1
        if pos == orbit_len:
            pos, bx = 0, bx0
        else:
            bx = (bx + BX_STEP) % BX_MOD
    return out


def frame_sequence(cand_lists, bx0=0, orbit_len=594, flags=0, start_pos=0):
    """Back-to-back slots with the headers that match the block's counters."""
    fields = header_fields(len(cand_lists), bx0, orbit_len, start_pos)
    return [frame_from_candidates(bx, orbit, cands, flags)
            for (bx, orbit), cands in zip(fields, cand_lists)]


def region_of(eta, phi, phi_ctr=0):
    """Region of a point inside the sector, or None."""
    s = wrap(phi - phi_ctr)
    if not -SECTOR_ETA <= eta < SECTOR_ETA or not -3 * COLUMN_PHI // 2 <= s < 3 * COLUMN_PHI // 2:
        return None
    row = 0 if eta < 0 else 1
    column = (s + 3 * COLUMN_PHI // 2) // COLUMN_PHI
    return 3 * row + column


def pack(items, phi_ctr=0):
    """108 words from (pt, eta, phi, weight) items, pT-sorted per region.

    An item outside the sector is put in the region with the fewest entries,
    and entries beyond 18 per region, the softest, are left out.
    """
    regions = [[] for _ in range(NREG)]
    for pt, eta, phi, weight in items:
        region = region_of(eta, phi, phi_ctr)
        if region is None:
            region = min(range(NREG), key=lambda r: len(regions[r]))
        regions[region].append((int(pt), int(eta), wrap(phi), int(weight)))
    out = [0] * NCAND_FRAME
    for r, entries in enumerate(regions):
        entries.sort(key=lambda e: -e[0])
        for k, (pt, eta, phi, weight) in enumerate(entries[:NRANK_FRAME]):
            out[NRANK_FRAME * r + k] = words.cand_word(pt, eta, phi, weight)
    return out


# -----------------------------------------------------------------------------
# Candidate sets
# -----------------------------------------------------------------------------
class CandGen:
    def __init__(self, seed, phi_ctr=0):
        self.rng = np.random.default_rng(seed)
        self.phi_ctr = phi_ctr

    def _pt(self, gev):
        return int(min(words.PT_MAX, max(1, round(gev * GEV))))

    def _spot(self):
        eta = int(self.rng.integers(-SECTOR_ETA, SECTOR_ETA))
        phi = wrap(self.phi_ctr + int(self.rng.integers(-240, 240)))
        return eta, phi

    def empty(self):
        return [0] * NCAND_FRAME

    def random(self, count=None, pt_mean=4.0, zero_weight=0.1, wide=0.1):
        """count candidates anywhere in phi and eta, some with weight 0 or |eta| above 550."""
        count = int(self.rng.integers(0, NCAND_FRAME + 1)) if count is None else count
        out = [0] * NCAND_FRAME
        for index in self.rng.choice(NCAND_FRAME, size=count, replace=False):
            pt = self._pt(self.rng.exponential(pt_mean))
            limit = 2047 if self.rng.uniform() < wide else 550
            eta = int(self.rng.integers(-limit, limit + 1))
            phi = int(self.rng.integers(-1024, 1024))
            weight = 0 if self.rng.uniform() < zero_weight else int(self.rng.integers(1, 256))
            out[int(index)] = words.cand_word(pt, eta, phi, weight)
        return out

    def full(self, pt_mean=4.0):
        """All 108 slots with contributing candidates, each inside its own region."""
        out = []
        for r in range(NREG):
            row, column = divmod(r, 3)
            entries = []
            for _ in range(NRANK_FRAME):
                eta = int(self.rng.integers(-ETA_CONTRIB, 1)) + ETA_CONTRIB * row
                offset = int(self.rng.integers(0, COLUMN_PHI)) + COLUMN_PHI * column
                phi = wrap(self.phi_ctr - 3 * COLUMN_PHI // 2 + offset)
                entries.append((self._pt(self.rng.exponential(pt_mean)), eta, phi))
            entries.sort(key=lambda e: -e[0])
            out += [words.cand_word(pt, eta, phi) for pt, eta, phi in entries]
        return out

    def seeds(self, count=13, pt_min=100, pt_max=4000):
        """count candidates of distinct pT, at least 150 apart in eta or 160 in phi."""
        if count > 14 * 3:
            raise ValueError("at most 42 separated seeds")
        pts = sorted(self.rng.choice(np.arange(pt_min, pt_max), size=count, replace=False),
                     reverse=True)
        out = [0] * NCAND_FRAME
        places = self.rng.permutation(NCAND_FRAME)[:count]
        for j, (pt, index) in enumerate(zip(pts, places)):
            eta, phi = seed_position(j)
            out[int(index)] = words.cand_word(int(pt), eta, phi)
        return out

    def pileup(self, n_soft=60, n_hard=1, soft_gev=1.5, full_phi=False):
        """Many soft candidates over the sector with a few harder ones.

        With full_phi the candidates are spread over the whole phi range, so
        the vector sum is small against the scalar sum, as it is for a
        detector's full azimuth.
        """
        items = []
        for n in range(self.rng.poisson(n_soft) + n_hard):
            eta, phi = self._spot()
            if full_phi:
                phi = int(self.rng.integers(-720, 720))
            gev = 0.25 + self.rng.exponential(soft_gev) if n >= n_hard else \
                5 + self.rng.exponential(20)
            items.append((self._pt(gev), eta, phi, 255))
        return pack(items, self.phi_ctr)


def seed_position(j):
    """Position of separated seed j (0 to 41), clear of every other by more than 127.

    Seven eta columns 150 apart and six phi rows at -600, -200, 200, 600,
    -440 and -40, at least 160 apart through the wrap.
    """
    return -450 + SEED_SPACING * (j % 7), wrap(-600 + 400 * (j // 7))


# -----------------------------------------------------------------------------
# Frames from tq_pfc
# -----------------------------------------------------------------------------
def _tqmodel():
    here = str(pathlib.Path(__file__).resolve().parents[1])
    if here not in sys.path:
        sys.path.insert(0, here)
    import tqmodel
    from tqmodel import gen as tqgen
    return tqmodel, tqgen


def pfc_slots(count, seed, n_pu=30, n_jets=2, phi_ctr=0, orbit_len=594):
    """Slots that tq_pfc sends for count generator events, and its model result.

    The first slot carries tq_pfc's aligning event, so its header has ORBIT
    set and BX 0, which aligns tq_jetmet as well.
    """
    tqmodel, tqgen = _tqmodel()
    events_gen = tqgen.EventGen(seed, phi_ctr=phi_ctr)
    specs = [events_gen.pileup(n_pu=n_pu, n_jets=n_jets) for _ in range(count)]
    trace = tqmodel.build_trace(specs, orbit_len=orbit_len)
    cfg = tqmodel.Config(phi_ctr=phi_ctr, orbit_len=orbit_len)
    result = tqmodel.Model(cfg).run(trace)
    frames = sorted(result.frames, key=lambda f: f.header_cycle)
    for previous, frame in zip(frames, frames[1:]):
        if frame.header_cycle != previous.header_cycle + 48:
            raise RuntimeError("tq_pfc frames are not back to back")
    slots = [words.Slot([[words.Beat(*beat) for beat in frame.beats[s]] for s in range(3)])
             for frame in frames]
    return slots, result
