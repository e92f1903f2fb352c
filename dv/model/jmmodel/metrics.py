# =============================================================================
# metrics.py : missing-energy accuracy against double precision
# =============================================================================
from . import algo
from .config import NRANK_FRAME, PHI_PERIOD, as_config

MAG_MIN = 40
MAG_REL = 0.01
MAG_ABS = 1.0
ANGLE_TOL = 2.0


def angle_error(bit, exact):
    """Difference of two angles in phi LSB, taken into [-720, 720)."""
    return ((bit - exact + PHI_PERIOD / 2) % PHI_PERIOD) - PHI_PERIOD / 2


def met_accuracy(cand_lists, cfg=None, nrank=NRANK_FRAME, mag_min=MAG_MIN):
    """Bit-accurate MET and MET_PHI against double precision over many events.

    Events whose double-precision magnitude is below mag_min LSB are not
    counted. An event is within the requirement when its magnitude error is
    at most 1 % of the magnitude plus 1 LSB and its angle error at most
    2 LSB.
    """
    cfg = as_config(cfg)
    rows = []
    for number, cands in enumerate(cand_lists):
        exact_mag, exact_angle = algo.met_double(cands, cfg.eta_max, nrank)
        if exact_mag < mag_min:
            continue
        bit = algo.met(cands, cfg, nrank)
        mag_err = abs(bit["met"] - exact_mag)
        allowed = MAG_REL * exact_mag + MAG_ABS
        ang_err = abs(angle_error(bit["met_phi"], exact_angle))
        rows.append({"event": number, "mag": exact_mag, "angle": exact_angle,
                     "met": bit["met"], "met_phi": bit["met_phi"], "mag_err": mag_err,
                     "mag_ratio": mag_err / allowed, "angle_err": ang_err,
                     "within": mag_err <= allowed and ang_err <= ANGLE_TOL})
    if not rows:
        return {"count": 0, "within": None, "rows": rows}
    return {"count": len(rows),
            "within": sum(r["within"] for r in rows) / len(rows),
            "worst_mag_err": max(r["mag_err"] for r in rows),
            "worst_mag_ratio": max(r["mag_ratio"] for r in rows),
            "worst_angle_err": max(r["angle_err"] for r in rows),
            "failures": [r for r in rows if not r["within"]],
            "rows": rows}


def summary(result):
    if not result["count"]:
        return "no event with a magnitude of at least 40 LSB"
    return (f"{result['count']} events, {100 * result['within']:.2f} % within, worst magnitude "
            f"error {result['worst_mag_err']:.3f} LSB ({result['worst_mag_ratio']:.3f} of the "
            f"allowance), worst angle error {result['worst_angle_err']:.3f} LSB")
