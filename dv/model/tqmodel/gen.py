# =============================================================================
# gen.py : event generator for pile-up, jets and directed cases
# =============================================================================
"""Pile-up, jet, full and overflowing events, and directed placement."""
import numpy as np

from . import geom
from .trace import EventSpec, obj

GEV = 4.0
EXT_ETA = 648
EXT_PHI = 312
SPILL = 1.04
MERGE = 6
LINKS = {"trk": 3, "had": 2, "em": 2, "mu": 1}
MAX_BEATS = 47


class EventGen:
    def __init__(self, seed, phi_ctr=0):
        self.rng = np.random.default_rng(seed)
        self.phi_ctr = phi_ctr

    # -------------------------------------------------------------------------
    # Placement helpers
    # -------------------------------------------------------------------------
    def at(self, region, leta, lphi):
        """Global (eta, phi) of a region-local point."""
        return geom.to_global(region, leta, lphi, self.phi_ctr)

    def obj_at(self, region, leta, lphi, pt, z0=0, **extra):
        eta, phi = self.at(region, leta, lphi)
        return obj(pt, eta, phi, z0, **extra)

    def sector_obj(self, eta, s, pt, z0=0, **extra):
        """Object at sector coordinates (eta, phi offset from the sector centre)."""
        return obj(pt, eta, geom.wrap(int(s) + self.phi_ctr), z0, **extra)

    # -------------------------------------------------------------------------
    # Building blocks
    # -------------------------------------------------------------------------
    def _pt(self, gev):
        return int(min(16383, max(0, round(gev * GEV))))

    def _position(self, spill=SPILL):
        eta = self.rng.uniform(-EXT_ETA * spill, EXT_ETA * spill)
        s = self.rng.uniform(-EXT_PHI * spill, EXT_PHI * spill)
        return eta, s

    def _charged(self, out, gev, eta, s, z0, pv):
        out["trk"].append((gev, eta, s, z0 + self.rng.normal(0, 3), pv))
        fraction = self.rng.uniform(0, 0.4) if self.rng.uniform() < 0.5 else 0.0
        out["em"].append((gev * fraction * self.rng.normal(1, 0.1),
                          eta + self.rng.normal(0, 2), s + self.rng.normal(0, 2), 0, pv))
        out["had"].append((gev * (1 - fraction) * self.rng.normal(1, 0.2),
                           eta + self.rng.normal(0, 3), s + self.rng.normal(0, 3), 0, pv))

    def _pileup(self, out, n_pu):
        for _ in range(self.rng.poisson(n_pu)):
            z0 = self.rng.normal(0, 100)
            for _ in range(self.rng.poisson(1.2)):
                self._charged(out, 2 + self.rng.exponential(1.5), *self._position(), z0, 0.0)
            for _ in range(self.rng.poisson(0.4)):
                eta, s = self._position()
                out["had"].append((1 + self.rng.exponential(1.5), eta, s, 0, 0.0))
            for _ in range(self.rng.poisson(0.8)):
                eta, s = self._position()
                out["em"].append((0.5 + self.rng.exponential(1.0), eta, s, 0, 0.0))

    def _jet(self, out, pv_z0):
        gev = 30 + self.rng.exponential(40)
        axis_eta = self.rng.uniform(-576, 576)
        axis_s = self.rng.uniform(-240, 240)
        count = 2 + self.rng.poisson(8)
        shares = self.rng.dirichlet(np.full(count, 0.7)) * gev
        for share in shares:
            eta = axis_eta + self.rng.normal(0, 15)
            s = axis_s + self.rng.normal(0, 15)
            kind = self.rng.uniform()
            if kind < 0.60:
                self._charged(out, share, eta, s, pv_z0, 1.0)
            elif kind < 0.85:
                split = self.rng.uniform(0.2, 0.8)
                for part, sign in ((split, 1), (1 - split, -1)):
                    out["em"].append((share * part, eta + sign * self.rng.normal(0, 3),
                                      s + sign * self.rng.normal(0, 3), 0, 1.0))
            else:
                out["had"].append((share * self.rng.normal(1, 0.2), eta, s, 0, 1.0))

    def _leptons(self, out, pv_z0):
        if self.rng.uniform() < 0.3:
            gev = 5 + self.rng.exponential(15)
            eta, s = self._position(0.9)
            out["trk"].append((gev, eta, s, pv_z0 + self.rng.normal(0, 3), 1.0))
            out["em"].append((gev * self.rng.normal(1, 0.03), eta + self.rng.normal(0, 1.5),
                              s + self.rng.normal(0, 1.5), 0, 1.0))
        if self.rng.uniform() < 0.3:
            gev = 3 + self.rng.exponential(15)
            eta, s = self._position(0.9)
            out["trk"].append((gev, eta, s, pv_z0 + self.rng.normal(0, 3), 1.0))
            out["mu"].append((gev * self.rng.normal(1, 0.05), eta + self.rng.normal(0, 2),
                              s + self.rng.normal(0, 2), 0, 1.0))

    @staticmethod
    def _cluster(deposits):
        """Greedy merge of deposits closer than MERGE in both coordinates."""
        clusters = []
        for gev, eta, s, _, pv in sorted(deposits, key=lambda d: -d[0]):
            if gev <= 0:
                continue
            for cluster in clusters:
                if abs(cluster[1] - eta) <= MERGE and abs(cluster[2] - s) <= MERGE:
                    total = cluster[0] + gev
                    cluster[1] = (cluster[0] * cluster[1] + gev * eta) / total
                    cluster[2] = (cluster[0] * cluster[2] + gev * s) / total
                    cluster[4] = (cluster[0] * cluster[4] + gev * pv) / total
                    cluster[0] = total
                    break
            else:
                clusters.append([gev, eta, s, 0, pv])
        return clusters

    def _spec(self, out, pv_z0, vtx_cycle):
        thresholds = {"trk": 2.0, "had": 2.0, "em": 1.0, "mu": 0.0}
        lists = {"trk": out["trk"], "mu": out["mu"],
                 "had": self._cluster(out["had"]), "em": self._cluster(out["em"])}
        spec = EventSpec(vtx_z0=int(np.clip(round(pv_z0), -511, 511)))
        spec.vtx_cycle = int(self.rng.integers(0, 73)) if vtx_cycle == "random" else vtx_cycle
        for kind, items in lists.items():
            objects = []
            for gev, eta, s, z0, pv in items:
                pt = self._pt(gev)
                if gev < thresholds[kind] or pt == 0:
                    continue
                made = self.sector_obj(int(np.clip(round(eta), -2048, 2047)), round(s), pt,
                                       int(np.clip(round(z0), -512, 511)))
                made["pv"] = round(float(pv), 3)
                objects.append(made)
            self._to_links(spec, kind, objects)
        return spec

    def _to_links(self, spec, kind, objects):
        count = LINKS[kind]
        objects = sorted(objects, key=lambda o: -o["pt"])[:count * MAX_BEATS]
        order = self.rng.permutation(len(objects))
        links = [[] for _ in range(count)]
        for position, index in enumerate(order):
            links[position % count].append(objects[index])
        setattr(spec, kind, links)

    # -------------------------------------------------------------------------
    # Event kinds
    # -------------------------------------------------------------------------
    def pileup(self, n_pu=30, n_jets=2, vtx_cycle="random"):
        out = {"trk": [], "had": [], "em": [], "mu": []}
        pv_z0 = float(np.clip(self.rng.normal(0, 60), -400, 400))
        self._pileup(out, n_pu)
        for _ in range(n_jets):
            self._jet(out, pv_z0)
        self._leptons(out, pv_z0)
        return self._spec(out, pv_z0, vtx_cycle)

    def empty(self, vtx_cycle="random"):
        spec = EventSpec(vtx_z0=int(self.rng.integers(-100, 101)))
        spec.vtx_cycle = int(self.rng.integers(0, 73)) if vtx_cycle == "random" else vtx_cycle
        return spec

    def _random_obj(self, spill=1.0, z0=0):
        eta, s = self._position(spill * 0.999)
        pt = self._pt(1 + self.rng.exponential(5))
        return self.sector_obj(int(round(eta)), int(round(s)), max(pt, 1),
                               int(np.clip(round(z0 + self.rng.normal(0, 30)), -512, 511)))

    def full(self, vtx_cycle="random"):
        spec = self.empty(vtx_cycle)
        for kind in ("trk", "had", "em", "mu"):
            links = [[self._random_obj(1.0, spec.vtx_z0) for _ in range(MAX_BEATS)]
                     for _ in range(LINKS[kind])]
            setattr(spec, kind, links)
        return spec

    def at_capacity(self, capacity, vtx_cycle="random", tries=20000):
        """Every list of every region filled exactly to its capacity, so nothing drops.

        capacity maps each object type to its region capacity. Each object is
        drawn inside a region still short of its list and kept only when
        every region it is routed to has room.
        """
        spec = self.empty(vtx_cycle)
        for kind, limit in capacity.items():
            counts = [0] * geom.NREG
            objects = []
            for _ in range(tries):
                short = [r for r in range(geom.NREG) if counts[r] < limit]
                if not short:
                    break
                region = short[int(self.rng.integers(0, len(short)))]
                leta = int(self.rng.integers(-geom.EXT_ETA, geom.EXT_ETA))
                lphi = int(self.rng.integers(-geom.EXT_PHI, geom.EXT_PHI))
                pt = self._pt(1 + self.rng.exponential(5))
                z0 = int(np.clip(round(spec.vtx_z0 + self.rng.normal(0, 30)), -512, 511))
                item = self.obj_at(region, leta, lphi, max(pt, 1), z0)
                routed = [r for r, _, _, _ in geom.route(item["eta"], item["phi"], self.phi_ctr)]
                if any(counts[r] >= limit for r in routed):
                    continue
                for r in routed:
                    counts[r] += 1
                objects.append(item)
            if min(counts) < limit:
                raise RuntimeError(f"{kind} lists not filled to {limit} in {tries} draws")
            self._to_links(spec, kind, objects)
        return spec

    def overflow(self, region=None, vtx_cycle="random"):
        """Every list of one region past its capacity, with repeated pT values."""
        spec = self.empty(vtx_cycle)
        region = int(self.rng.integers(0, 6)) if region is None else region
        counts = {"trk": 30, "had": 20, "em": 16, "mu": 4}
        for kind, count in counts.items():
            objects = []
            for _ in range(count):
                leta = int(self.rng.integers(-280, 280))
                lphi = int(self.rng.integers(-76, 76))
                pt = int(self.rng.choice([8, 8, 20, 40, 40, 100, int(self.rng.integers(4, 400))]))
                z0 = int(np.clip(spec.vtx_z0 + self.rng.integers(-30, 31), -512, 511))
                objects.append(self.obj_at(region, leta, lphi, pt, z0))
            self._to_links(spec, kind, objects)
        return spec
