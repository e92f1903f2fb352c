# =============================================================================
# metrics.py : PUPPI weight accuracy and separation
# =============================================================================
import numpy as np


def neutral_weights(result, trace=None, skip_trivial=False, core_only=False):
    """Rows (bit weight, float weight, truth) over every valid neutral.

    truth is the primary-vertex fraction of the source cluster when the
    trace holds generator objects, else None.
    """
    rows = []
    for event in result.events:
        for info in event.get("regions", []):
            for slot, detail in enumerate(info["puppi"]):
                if detail is None:
                    continue
                if skip_trivial and detail["trivial"]:
                    continue
                if core_only and not info["neutral"][slot]["core"]:
                    continue
                truth = None
                if trace is not None:
                    truth = _truth(trace, event, info, slot, result.sizes.nhad)
                rows.append((detail["weight_bit"], detail["weight_float"], truth))
    return rows


def _truth(trace, event, info, slot, nhad):
    kind = "had" if slot < nhad else "em"
    index = slot if slot < nhad else slot - nhad
    record = info["lists"][kind][index]
    source = trace.sources.get((record["port"], event["head"] + record["cycle"]))
    if source is None:
        return None
    return source.get("pv")


def weight_error(result, skip_trivial=False):
    """Mean absolute error and fraction within 2/64 of the bit weights."""
    rows = neutral_weights(result, skip_trivial=skip_trivial)
    if not rows:
        return {"count": 0, "mae": None, "within": None}
    bit = np.array([r[0] for r in rows])
    flt = np.array([r[1] for r in rows])
    err = np.abs(bit - flt)
    return {"count": len(rows), "mae": float(err.mean()),
            "within": float(np.mean(err <= 2.0 / 64.0)), "max": float(err.max())}


def separation(result, trace, skip_trivial=True):
    """Weight statistics of pile-up and primary-vertex neutrals."""
    rows = neutral_weights(result, trace, skip_trivial=skip_trivial)
    pileup = np.array([r[0] for r in rows if r[2] is not None and r[2] < 0.2])
    primary = np.array([r[0] for r in rows if r[2] is not None and r[2] > 0.8])
    every = np.array([r[0] for r in rows])
    out = {"count": len(rows), "pileup": len(pileup), "primary": len(primary)}
    if len(every):
        out["zero"] = float(np.mean(every < 1 / 256))
        out["one"] = float(np.mean(every > 250 / 256))
        out["quartiles"] = [float(q) for q in np.quantile(every, [0.25, 0.5, 0.75])]
    if len(pileup):
        out["pileup_mean"] = float(pileup.mean())
    if len(primary):
        out["primary_mean"] = float(primary.mean())
    return out


def occupancy(result):
    """Mean and maximum routed count per region and type."""
    counts = {}
    for event in result.events:
        for info in event.get("regions", []):
            for kind, value in info["routed"].items():
                counts.setdefault(kind, []).append(value)
    return {kind: (float(np.mean(v)), int(np.max(v))) for kind, v in counts.items()}
