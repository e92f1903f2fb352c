# =============================================================================
# physics.py : region bundle probes and PUPPI weight figures
# =============================================================================
import numpy as np
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import scoreboard as sb
from topenv import LEAD, TopEnv
from tqmodel import Config, Model, build_trace

# -----------------------------------------------------------------------------
# Region bundle records of the design specification
# -----------------------------------------------------------------------------
NCH = 22
NNE = 27
CH_W = 50
NE_W = 47
LOC_W = 10
ID_CH_HAD = 1
ID_ELECTRON = 2
ID_MUON = 3
ID_NE_HAD = 4
ID_PHOTON = 5
FULL_SCALE = 256.0
MAE_LIMIT = 1.0 / 64.0
WITHIN_LIMIT = 2.0 / 64.0
WITHIN_FRACTION = 0.99


def _bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def _sbits(word, lsb, width):
    value = _bits(word, lsb, width)
    return value - (1 << width) if value >> (width - 1) else value


def decode_neutrals(bus):
    """The 27 neutral slots of a bundle, None where valid is clear."""
    out = []
    for slot in range(NNE):
        word = _bits(bus, slot * NE_W, NE_W)
        if not _bits(word, 38, 1):
            out.append(None)
            continue
        out.append({"slot": slot, "pt": _bits(word, 0, 14), "eta": _sbits(word, 14, LOC_W),
                    "phi": _sbits(word, 24, LOC_W), "core": _bits(word, 34, 1),
                    "id": _bits(word, 35, 3), "weight": _bits(word, 39, 8)})
    return out


def decode_charged(bus):
    """The 22 charged slots of a bundle, None where valid is clear."""
    out = []
    for index in range(NCH):
        word = _bits(bus, index * CH_W, CH_W)
        if not _bits(word, 48, 1):
            out.append(None)
            continue
        out.append({"index": index, "pt": _bits(word, 0, 14), "eta": _sbits(word, 14, LOC_W),
                    "phi": _sbits(word, 24, LOC_W), "z0": _sbits(word, 34, 10),
                    "core": _bits(word, 44, 1), "id": _bits(word, 45, 3),
                    "vtx": _bits(word, 49, 1)})
    return out


# -----------------------------------------------------------------------------
# Probe of the link and PUPPI bundles inside tq_pfc
# -----------------------------------------------------------------------------
class BundleProbe:
    """Keeps every region bundle that leaves tq_link and tq_puppi, by wire name."""

    STAGES = {"link": ("lk_valid", "lk_region", "lk_tag", "lk_ch", "lk_ne"),
              "puppi": ("pp_valid", "pp_region", "pp_tag", "pp_ch", "pp_ne")}

    def __init__(self, dut):
        self.dut = dut
        self.bundles = {"link": [], "puppi": []}
        self.signals = {stage: [getattr(dut, name) for name in names]
                        for stage, names in self.STAGES.items()}

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            for stage, (valid, region, tag, charged, neutral) in self.signals.items():
                if not int(valid.value):
                    continue
                self.bundles[stage].append({
                    "region": int(region.value), "tag": int(tag.value),
                    "charged": decode_charged(charged.value.to_unsigned()),
                    "neutral": decode_neutrals(neutral.value.to_unsigned())})

    def bundle(self, stage, event, region):
        """Bundle of a model event and region, or None when it was not seen."""
        tag = (event["number"] % 256) | (event["epoch"] << 8)
        for item in self.bundles[stage]:
            if item["region"] == region and item["tag"] == tag:
                return item
        return None


async def run_probed(dut, events, gaps_seed=None, cfg=None):
    """run_events with the bundle probe attached; returns (env, probe)."""
    rng = None if gaps_seed is None else np.random.default_rng(gaps_seed)
    trace = build_trace(events, lead=LEAD, gaps=rng)
    probe = BundleProbe(dut)
    cocotb.start_soon(probe.run())
    env = TopEnv(dut, trace, cfg)
    await env.run()
    return env, probe


# -----------------------------------------------------------------------------
# Bundle compare against the model
# -----------------------------------------------------------------------------
CHARGED_FIELDS = ("pt", "eta", "phi", "z0", "core", "id")
NEUTRAL_FIELDS = ("pt", "eta", "phi", "core", "id")


def _differ(seen, want, fields):
    if (seen is None) != (want is None):
        return "valid" if seen is None else "unexpected"
    if seen is None:
        return None
    bad = [f"{name} {seen[name]}/{want[name]}" for name in fields if seen[name] != want[name]]
    return ", ".join(bad) or None


def compare_bundles(env, probe, max_report=10):
    """Every link and PUPPI bundle slot against the bit-accurate model."""
    reported = 0
    checked = 0
    limit = env.trace.n_cycles
    for event in env.result.events:
        if event.get("killed") or "regions" not in event:
            continue
        for info in event["regions"]:
            region = info["region"]
            # tq_puppi hands over on cycle 117 + 8r, so later regions are out of the trace
            if event["head"] + 117 + 8 * region + 2 >= limit:
                continue
            want_charged = {c["index"]: c for c in info["charged"]}
            for stage in ("link", "puppi"):
                seen = probe.bundle(stage, event, region)
                where = f"event {event['number']} region {region} {stage} bundle"
                if seen is None:
                    env.fail(f"{where} not seen")
                    continue
                checked += 1
                neutral_fields = NEUTRAL_FIELDS + (("weight",) if stage == "puppi" else ())
                charged_fields = CHARGED_FIELDS + (("vtx",) if stage == "puppi" else ())
                want_neutral = info["neutral_link"] if stage == "link" else info["neutral"]
                rows = [(f"neutral slot {s}", seen["neutral"][s], want_neutral[s],
                         neutral_fields) for s in range(NNE)]
                rows += [(f"charged {t}", seen["charged"][t], want_charged.get(t),
                          charged_fields) for t in range(NCH)]
                for name, got, want, fields in rows:
                    text = _differ(got, want, fields)
                    if text is None:
                        continue
                    reported += 1
                    if reported <= max_report:
                        env.fail(f"{where} {name}: {text} (design/model)")
    if reported > max_report:
        env.fail(f"{reported} bundle slots differ from the model in all")
    return checked


# -----------------------------------------------------------------------------
# Views of one event
# -----------------------------------------------------------------------------
def model_event(env, index):
    head = env.trace.event_cycles[index]
    for event in env.result.events:
        if event["head"] == head:
            return event
    raise KeyError(index)


def emitted(env, index):
    """Decoded candidate words of trace event index as (region, candidate)."""
    frame = env.frame_of(index)
    if frame is None:
        env.fail(f"event {index} gave no output frame")
        return []
    return [(region, cand) for region in range(sb.NREG)
            for cand in sb.region_candidates(frame, region)]


def emitted_at(env, index, pid, eta, phi):
    return [(region, cand) for region, cand in emitted(env, index)
            if cand["id"] == pid and cand["eta"] == eta and cand["phi"] == phi]


def link_neutrals(bundle, region, phi_ctr=0):
    """Valid link-stage neutrals of a bundle keyed by (id, global eta, global phi)."""
    out = {}
    if bundle is None:
        return out
    for cand in bundle["neutral"]:
        if cand is not None:
            key = (cand["id"],) + sb.to_global(region, cand["eta"], cand["phi"], phi_ctr)
            out[key] = cand
    return out


def link_charged(bundle, region, phi_ctr=0):
    """Valid link-stage charged candidates keyed by (global eta, global phi)."""
    out = {}
    if bundle is None:
        return out
    for cand in bundle["charged"]:
        if cand is not None:
            out[sb.to_global(region, cand["eta"], cand["phi"], phi_ctr)] = cand
    return out


def model_link_neutrals(info, phi_ctr=0):
    out = {}
    for cand in info["neutral_link"]:
        if cand is not None:
            key = (cand["id"],) + sb.to_global(info["region"], cand["eta"], cand["phi"], phi_ctr)
            out[key] = cand
    return out


def weighted(residual, weight):
    return (residual * weight) >> 8


# -----------------------------------------------------------------------------
# PUPPI weight error against the double-precision model
# -----------------------------------------------------------------------------
def _float_details(env):
    # The configuration reaches the block as register writes, so the float
    # model takes the same writes as the bit-accurate one when there are any.
    plan = getattr(env, "plan", None)
    if plan is not None:
        result = Model(Config(), mode="float").run(env.trace, writes=plan.writes)
    else:
        result = Model(env.cfg, mode="float").run(env.trace)
    out = {}
    for event in result.events:
        for info in event.get("regions", []):
            out[(event["head"], info["region"])] = info
    return out


def _figures(pairs):
    if not pairs:
        return {"count": 0, "mae": None, "within": None, "max": None}
    block = np.array([p[0] for p in pairs], dtype=float) / FULL_SCALE
    exact = np.array([p[1] for p in pairs], dtype=float)
    error = np.abs(block - exact)
    return {"count": len(pairs), "mae": float(error.mean()),
            "within": float(np.mean(error <= WITHIN_LIMIT)), "max": float(error.max())}


def weight_error(env, probe):
    """Figures over every formed neutral, the non-trivial ones and the emitted ones.

    The formed neutrals take the block's weight from the PUPPI bundle, and the
    emitted ones the weight field of the output word. Both are set against the
    double-precision weight of the same neutral slot.
    """
    exact = _float_details(env)
    formed = []
    nontrivial = []
    for event in env.result.events:
        if event.get("killed") or "regions" not in event:
            continue
        for info in event["regions"]:
            bundle = probe.bundle("puppi", event, info["region"])
            other = exact.get((event["head"], info["region"]))
            if bundle is None or other is None:
                continue
            for slot, detail in enumerate(info["puppi"]):
                if detail is None or bundle["neutral"][slot] is None:
                    continue
                pair = (bundle["neutral"][slot]["weight"], other["puppi"][slot]["weight_float"])
                formed.append(pair)
                if not detail["trivial"]:
                    nontrivial.append(pair)

    out_pairs = []
    unmatched = 0
    by_head = {e["head"]: e for e in env.result.events if "regions" in e}
    for index, head in enumerate(env.trace.event_cycles):
        event = by_head.get(head)
        if event is None:
            continue
        for region, cand in emitted(env, index):
            if cand["id"] not in (ID_NE_HAD, ID_PHOTON):
                continue
            info = event["regions"][region]
            slots = [s for s, n in enumerate(info["neutral"])
                     if n is not None and n["core"] and n["id"] == cand["id"]
                     and sb.to_global(region, n["eta"], n["phi"], env.cfg.phi_ctr)
                     == (cand["eta"], cand["phi"])]
            if len(slots) > 1:
                slots = [s for s in slots if info["neutral"][s]["weight"] == cand["weight"]]
            if not slots:
                unmatched += 1
                continue
            other = exact[(head, region)]["puppi"][slots[0]]
            out_pairs.append((cand["weight"], other["weight_float"]))
    return {"formed": _figures(formed), "nontrivial": _figures(nontrivial),
            "emitted": _figures(out_pairs), "unmatched": unmatched}


def describe_figures(name, figures):
    if not figures["count"]:
        return f"PUPPI weight error, {name}: no weights"
    return (f"PUPPI weight error, {name}: {figures['count']} weights, mean |dw| "
            f"{figures['mae'] * 64:.3f}/64, within 2/64 {100 * figures['within']:.2f} %, "
            f"max {figures['max'] * 64:.3f}/64")

