# =============================================================================
# cases.py : directed cases with their stated outcomes
# =============================================================================
"""Directed cases of tq_jetmet.

A case is a list of steps and a check. Steps are applied in order:

  ("slot", Slot)                         one frame slot
  ("write", offset, data, strb, rel)     APB write; rel is the completing
                                         cycle after beat 0 of the last slot,
                                         None for the model's default
  ("read", key, offset, rel)             APB read, kept under key
  ("areset" | "preset" | "both", rel, length)

After the steps, run_case passes FLUSH well-formed empty frames that follow
the counters (flush_slots), so every output frame and status increment of
the case has left and no error is added. The check takes a CaseRun (outputs
per slot of the case, the case's frames delivered whole, counters after the
flush, reads) and asserts the outcomes that the case states. The outcomes
are worked out by hand from the construction of the case, so the same check
can judge the model and the design.
"""
import dataclasses

from . import gen, words
from .config import (CNT_ALIGN, CNT_JET_SAT, CNT_JET_TRUNC, CNT_MET_SAT, CNT_PROTO, CTRL_COMMIT,
                     FRAME, LATENCY, NCAND_FRAME, REG_CTRL, REG_EVENT, REG_SEED_THR, REG_STATE,
                     SIN_TABLE, STAGING)
from .model import JetMetModel
from .words import (HDR_IN_TRUNC, HDR_VTX_MISS, cand_word, clear_tvalid, corrupt_header,
                    drop_header, frame_from_candidates, header_tlast, move_tlast, set_tuser,
                    valid_on_idle)

OFFSET = {name: offset for offset, (name, _) in STAGING.items()}
FLUSH = (LATENCY + FRAME - 1) // FRAME + 1


@dataclasses.dataclass
class Case:
    name: str
    description: str
    steps: list
    check: object
    nrank: int = 18
    njet: int = 12


@dataclasses.dataclass
class CaseRun:
    outputs: list
    delivered: list
    counters: list
    reads: dict
    model: object = None


def run_case(case, model=None):
    """Applies a case to the model and returns what it produced."""
    model = model or JetMetModel(case.nrank, case.njet)
    outputs = []
    reads = {}

    def at(rel):
        base = model.slot_cycle()
        return None if rel is None or base is None else base + rel

    for step in case.steps:
        kind = step[0]
        if kind == "slot":
            outputs.append(model.slot(step[1]))
        elif kind == "write":
            _, offset, data, strb, rel = step
            reads.setdefault("pslverr", []).append(model.apb_write(offset, data, strb, at(rel)))
        elif kind == "read":
            _, key, offset, rel = step
            reads[key] = model.apb_read(offset, at(rel))
        elif kind == "areset":
            model.datapath_reset(at(step[1]), step[2])
        elif kind == "preset":
            model.register_reset(at(step[1]), step[2])
        elif kind == "both":
            model.both_reset(at(step[1]), step[2])
        else:
            raise ValueError(kind)
    own = len(model.frames)
    for slot in flush_slots(model):
        model.slot(slot)
    delivered = [f["words"] for f in model.frames[:own] if f["cut"] is None]
    return CaseRun(outputs, delivered, model.counters, reads, model)


def flush_slots(model, count=FLUSH):
    """count slots after the model's last: empty frames with the counters' headers.

    The slots are built one at a time from the model's counters, so the
    model must take each one before the next is made; while the block is
    unaligned they are idle.
    """
    for _ in range(count):
        fields = model.next_header()
        if fields is None:
            yield words.Slot.idle()
        else:
            yield frame_from_candidates(fields[0], fields[1], [0] * NCAND_FRAME)


# -----------------------------------------------------------------------------
# Building blocks
# -----------------------------------------------------------------------------
def write(offset, data, strb=0xF, rel=None):
    return ("write", offset, data, strb, rel)


def configure(**fields):
    """Staging writes and COMMIT, taken by the next orbit start."""
    steps = [write(OFFSET[name], value) for name, value in fields.items()]
    return steps + [write(REG_CTRL, CTRL_COMMIT)]


def cands(items):
    """108 words from {index: (pt, eta, phi[, weight])}."""
    out = [0] * NCAND_FRAME
    for index, item in items.items():
        pt, eta, phi = item[:3]
        weight = item[3] if len(item) > 3 else 255
        out[index] = cand_word(pt, eta, phi, weight)
    return out


def slots_of(cand_lists, bx0=0, orbit_len=594, flags=0):
    return [("slot", s) for s in gen.frame_sequence(cand_lists, bx0, orbit_len, flags)]


def header(out):
    return words.decode_out_header(out[0])


def jets(out):
    """(pt, eta, phi, nconst) of beats 1 to 12, None for a null word."""
    found = []
    for word in out[1:13]:
        if word == 0:
            found.append(None)
        else:
            jet = words.decode_jet(word)
            assert jet["spare"] == 0, "jet word bits 63:46 set"
            found.append((jet["pt"], jet["eta"], jet["phi"], jet["nconst"]))
    return found


def expect_jets(out, expected):
    wanted = list(expected) + [None] * (12 - len(expected))
    assert jets(out) == wanted, f"jets {jets(out)}, expected {wanted}"


def missing(out):
    return words.decode_met(out[13], out[14])


def expect_counters(run, **named):
    names = {"align0": CNT_ALIGN, "align1": CNT_ALIGN + 1, "align2": CNT_ALIGN + 2,
             "proto0": CNT_PROTO, "proto1": CNT_PROTO + 1, "proto2": CNT_PROTO + 2,
             "jet_trunc": CNT_JET_TRUNC, "jet_sat": CNT_JET_SAT, "met_sat": CNT_MET_SAT}
    wanted = [0] * 9
    for name, value in named.items():
        wanted[names[name]] = value
    assert run.counters == wanted, f"counters {run.counters}, expected {wanted}"


# -----------------------------------------------------------------------------
# Jets
# -----------------------------------------------------------------------------
def phi_wrap():
    # dphi(-715, 715) = 10 through the wrap; phi 620 is 95 from the seed
    event = cands({0: (200, 100, 715), 1: (80, 110, -715), 2: (50, 100, 620)})

    def check(run):
        out = run.outputs[0]
        expect_jets(out, [(280, 100, 715, 2)])
        assert header(out)["jet_trunc"] == 0

    return Case("phi_wrap", "A cone across the phi wrap", slots_of([event]), check)


def equal_seeds():
    # 2 and 7 tie at 100 in one cone, 40 and 60 tie at 150 far apart
    event = cands({7: (100, -300, 0), 2: (100, -300, 50), 40: (150, 300, -400),
                   60: (150, 300, 400)})

    def check(run):
        expect_jets(run.outputs[0], [(200, -300, 50, 2), (150, 300, -400, 1),
                                     (150, 300, 400, 1)])

    return Case("equal_seeds", "Equal seeds: the lower index seeds first and ranks first",
                slots_of([event]), check)


def cone_edge():
    # R = 92: dr2 8464 is inside, 8465 and 8500 are outside
    event = cands({0: (300, 0, 0), 1: (30, 92, 0), 2: (30, 0, -92), 3: (30, -92, 1),
                   4: (25, 60, 70)})

    def check(run):
        expect_jets(run.outputs[0], [(360, 0, 0, 3)])
        assert header(run.outputs[0])["jet_trunc"] == 0

    return Case("cone_edge", "Candidates on the cone edge and just outside",
                slots_of([event]), check)


def seed_threshold():
    # five candidates of 19 in one cone make no jet; one of 20 seeds 96; a
    # jet of 60 is sent and one of 59 is not
    below = cands({k: (19, 10 * k, 10 * k) for k in range(5)})
    at = cands({k: (20 if k == 3 else 19, 10 * k, 10 * k) for k in range(5)})
    jet_thr = cands({0: (60, -300, 0), 50: (59, 300, 0)})

    def check(run):
        expect_jets(run.outputs[0], [])
        assert missing(run.outputs[0])["sumet"] == 95
        assert header(run.outputs[0])["jet_trunc"] == 0
        expect_jets(run.outputs[1], [(96, 30, 30, 5)])
        expect_jets(run.outputs[2], [(60, -300, 0, 1)])
        assert header(run.outputs[2])["jet_trunc"] == 0

    return Case("seed_threshold", "Seeds at and below SEED_THR, jets at and below JET_THR",
                slots_of([below, at, jet_thr]), check)


def overlap():
    # the candidate at phi 50 lies in both cones and goes to the first
    event = cands({0: (200, 0, 0), 1: (150, 0, 100), 2: (40, 0, 50), 3: (30, 0, 140)})

    def check(run):
        expect_jets(run.outputs[0], [(240, 0, 0, 2), (180, 0, 100, 2)])

    return Case("overlap", "Overlapping cones", slots_of([event]), check)


def thirteenth_seed():
    items = {}
    for j in range(13):
        eta, phi = gen.seed_position(j)
        items[8 * j + 1] = (2000 - 100 * j, eta, phi)
    event = cands(items)

    def check(run):
        out = run.outputs[0]
        expect_jets(out, [(2000 - 100 * j, *gen.seed_position(j), 1) for j in range(12)])
        assert header(out)["jet_trunc"] == 1
        expect_counters(run, jet_trunc=1)

    return Case("thirteenth_seed", "A 13th seed sets JET_TRUNC", slots_of([event]), check)


def zero_thresholds():
    # weight 0 and eta beyond ETA_MAX do not contribute
    event = cands({50: (1, 10, 20), 0: (500, 0, 0, 0), 10: (300, 600, 0)})

    def check(run):
        out = run.outputs[0]
        expect_jets(out, [(1, 10, 20, 1)])
        assert header(out)["jet_trunc"] == 0 and missing(out)["sumet"] == 1

    steps = configure(seed_thr=0, jet_thr=0) + slots_of([event])
    return Case("zero_thresholds", "SEED_THR and JET_THR at 0 with one candidate", steps, check)


def jet_saturation():
    event = cands({k: (16383, 0, k) for k in range(5)})

    def check(run):
        out = run.outputs[0]
        expect_jets(out, [(65535, 0, 0, 5)])
        flags = header(out)
        assert flags["jet_sat"] == 1 and flags["met_sat"] == 1
        expect_counters(run, jet_sat=1, met_sat=1)

    return Case("jet_saturation", "Five full-scale constituents in one cone",
                slots_of([event]), check)


def full_back_to_back(count=6):
    """13 seeds and 95 soft candidates in every event, 12 jets each."""
    lists, expected = [], []
    seed_slots = [8 * j + 1 for j in range(13)]
    fillers = [i for i in range(NCAND_FRAME) if i not in seed_slots]
    for e in range(count):
        items, totals, members = {}, [], []
        for j, index in enumerate(seed_slots):
            pt = 3000 - 150 * j + 7 * e
            items[index] = (pt, *gen.seed_position(j))
            totals.append(pt)
            members.append(1)
        for f, index in enumerate(fillers):
            j = f % 13
            eta, phi = gen.seed_position(j)
            pt = 1 + (7 * f + e) % 19
            items[index] = (pt, eta + (13 * f) % 61 - 30, phi + (29 * f) % 61 - 30)
            totals[j] += pt
            members[j] += 1
        order = sorted(range(12), key=lambda j: (-totals[j], j))
        expected.append([(totals[j], *gen.seed_position(j), members[j]) for j in order])
        lists.append(cands(items))

    def check(run):
        for e in range(count):
            out = run.outputs[e]
            expect_jets(out, expected[e])
            assert header(out)["jet_trunc"] == 1
        expect_counters(run, jet_trunc=count)

    return Case("full_back_to_back", "Full frames back to back, 12 jets and a 13th seed each",
                slots_of(lists), check)


# -----------------------------------------------------------------------------
# Missing energy
# -----------------------------------------------------------------------------
def px_saturation():
    along = cands({k: (16383, 10 * k, 0) for k in range(3)})
    five = cands({k: (16383, 10 * k, 0) for k in range(5)})

    def check(run):
        met = missing(run.outputs[0])
        assert (met["px"], met["py"], met["sumet"]) == (32767, 0, 49149)
        assert abs(met["met"] - 49149) <= 1 and met["met_phi"] == -720
        assert header(run.outputs[0])["met_sat"] == 1
        assert header(run.outputs[0])["jet_sat"] == 0
        met = missing(run.outputs[1])
        assert (met["px"], met["met"], met["sumet"]) == (32767, 65535, 65535)
        expect_counters(run, met_sat=2, jet_sat=1)

    return Case("px_saturation", "px beyond 16 bits, then px, MET and sumET together",
                slots_of([along, five]), check)


def sumet_saturation():
    # C and Sn of the five directions cancel exactly in the table
    assert SIN_TABLE[72] + SIN_TABLE[72] + SIN_TABLE[360] == 2 * SIN_TABLE[216]
    phis = (0, 288, 576, -576, -288)
    event = cands({k: (16000, 0, phi) for k, phi in enumerate(phis)})

    def check(run):
        out = run.outputs[0]
        met = missing(out)
        assert (met["px"], met["py"], met["met"], met["met_phi"]) == (0, 0, 0, 0)
        assert met["sumet"] == 65535 and header(out)["met_sat"] == 1
        expect_jets(out, [(16000, 0, phi, 1) for phi in phis])
        expect_counters(run, met_sat=1)

    return Case("sumet_saturation", "sumET beyond 16 bits with a zero vector",
                slots_of([event]), check)


def zero_met():
    pairs = [cands({0: (100, 0, 100), 1: (100, 0, -620)}),
             cands({0: (100, 0, 0), 1: (100, 0, -720)})]

    def check(run):
        for out, phis in zip(run.outputs, ((100, -620), (0, -720))):
            met = missing(out)
            assert (met["px"], met["py"], met["met"], met["met_phi"]) == (0, 0, 0, 0)
            assert met["sumet"] == 200 and header(out)["met_sat"] == 0
            expect_jets(out, [(100, 0, phis[0], 1), (100, 0, phis[1], 1)])

    return Case("zero_met", "Back-to-back candidates: MET 0 and angle 0", slots_of(pairs), check)


# -----------------------------------------------------------------------------
# Headers and alignment
# -----------------------------------------------------------------------------
def one_jet(n):
    return cands({n % NCAND_FRAME: (100 + n, 0, 0)})


def header_missing_orbit():
    """s_pf0 header missing at an orbit start and on the event after it."""
    slots = gen.frame_sequence([one_jet(n) for n in range(8)], 200, 4, HDR_IN_TRUNC)
    slots[4] = drop_header(slots[4], 0)
    slots[5] = drop_header(slots[5], 0)

    def check(run):
        for n, out in enumerate(run.outputs):
            flags = header(out)
            assert (flags["bx"], flags["orbit"], flags["event"]) == \
                (200 + 6 * (n % 4), int(n % 4 == 0), n)
            assert flags["align_err"] == int(n in (4, 5)) and flags["in_trunc"] == 1
            assert flags["epoch"] == 1
            expect_jets(out, [(100 + n, 0, 0, 1)])
        expect_counters(run, align0=2)

    steps = configure(orbit_len=4) + [("slot", s) for s in slots]
    return Case("header_missing_orbit", "Header missing at an orbit start and one event later",
                steps, check)


def aligning_pf1_missing():
    slots = gen.frame_sequence([cands({1: (100, 5, 6)})] * 3, 4090)
    slots[0] = drop_header(slots[0], 1)

    def check(run):
        for n, bx in enumerate((4090, 0, 6)):
            flags = header(run.outputs[n])
            assert (flags["bx"], flags["orbit"], flags["event"]) == (bx, int(n == 0), n)
            assert flags["align_err"] == int(n == 0)
            expect_jets(run.outputs[n], [(100, 5, 6, 1)])
        expect_counters(run, align1=1)

    return Case("aligning_pf1_missing", "s_pf1 header missing on the aligning event",
                [("slot", s) for s in slots], check)


def silent_source():
    fields = gen.header_fields(9, 100, 4)
    steps = configure(orbit_len=4)
    for n, (bx, orbit) in enumerate(fields):
        if 2 <= n <= 6:
            steps.append(("slot", words.Slot.idle()))
        else:
            steps.append(("slot", frame_from_candidates(bx, orbit, one_jet(n), HDR_VTX_MISS)))

    def check(run):
        for n, out in enumerate(run.outputs):
            silent = 2 <= n <= 6
            flags = header(out)
            assert (flags["bx"], flags["orbit"], flags["event"]) == (100 + 6 * (n % 4),
                                                                     int(n % 4 == 0), n)
            assert flags["align_err"] == flags["proto_err"] == int(silent)
            assert flags["vtx_miss"] == int(not silent)
            if silent:
                assert out[1:] == [0] * 14
            else:
                expect_jets(out, [(100 + n, 0, 0, 1)])
        expect_counters(run, align0=5, align1=5, align2=5, proto0=180, proto1=180, proto2=180)

    return Case("silent_source", "Source silent for five events", steps, check)


def commit_orbit_flag():
    """Commit two events after an orbit start and an ORBIT bit set on the next header."""
    slots = gen.frame_sequence([cands({0: (300, 0, 0)})] * 8, 0, 4)
    for s in range(3):
        slots[3] = corrupt_header(slots[3], s, "orbit")
    steps = configure(orbit_len=4) + [("slot", s) for s in slots[:3]]
    steps += [write(REG_SEED_THR, 500), write(REG_CTRL, CTRL_COMMIT)]
    steps += [("slot", slots[3]), ("read", "ctrl_3", REG_CTRL, None), ("slot", slots[4]),
              ("read", "ctrl_4", REG_CTRL, None), ("read", "state_4", REG_STATE, None)]
    steps += [("slot", s) for s in slots[5:]]

    def check(run):
        for n, out in enumerate(run.outputs):
            flags = header(out)
            assert flags["epoch"] == (1 if n < 4 else 0)
            assert flags["align_err"] == int(n == 3) and flags["orbit"] == int(n % 4 == 0)
            expect_jets(out, [(300, 0, 0, 1)] if n < 4 else [])
        assert run.reads["ctrl_3"] == (1, False) and run.reads["ctrl_4"] == (0, False)
        assert run.reads["state_4"] == (2, False)
        expect_counters(run, align0=1, align1=1, align2=1)

    return Case("commit_orbit_flag", "No snapshot from an input ORBIT bit", steps, check)


def unequal_headers():
    slots = gen.frame_sequence([one_jet(n) for n in range(3)])
    slots[1] = corrupt_header(slots[1], 1, "vtx_miss")
    slots[1] = corrupt_header(slots[1], 2, "bit", bit=40)
    slots[2] = corrupt_header(slots[2], 0, "bx")

    def check(run):
        flags = [header(out) for out in run.outputs]
        assert [f["align_err"] for f in flags] == [0, 1, 1]
        assert [f["vtx_miss"] for f in flags] == [0, 1, 0]
        assert [f["bx"] for f in flags] == [0, 6, 12]
        expect_counters(run, align0=1, align1=2, align2=2)

    return Case("unequal_headers", "Header words that differ across streams",
                [("slot", s) for s in slots], check)


# -----------------------------------------------------------------------------
# Frame checks
# -----------------------------------------------------------------------------
def tlast_moved():
    # index 104 is stream 2 beat 45, index 107 stream 2 beat 46
    event = cands({104: (400, 0, 0), 107: (300, 0, 300), 0: (100, 0, -300)})
    slots = gen.frame_sequence([event, event])
    slots[1] = move_tlast(slots[1], 2, 45)

    def check(run):
        expect_jets(run.outputs[0], [(400, 0, 0, 1), (300, 0, 300, 1), (100, 0, -300, 1)])
        expect_jets(run.outputs[1], [(100, 0, -300, 1)])
        assert [header(out)["proto_err"] for out in run.outputs] == [0, 1]
        expect_counters(run, proto2=2)

    return Case("tlast_moved", "tlast on beat 45 instead of 46", [("slot", s) for s in slots],
                check)


def tvalid_low():
    # index 0 is stream 0 beat 1, index 3 stream 0 beat 2
    event = cands({0: (400, 0, 0), 3: (80, 10, 10)})
    slots = gen.frame_sequence([event, event])
    slots[1] = clear_tvalid(slots[1], 0, 1)

    def check(run):
        expect_jets(run.outputs[0], [(480, 0, 0, 2)])
        expect_jets(run.outputs[1], [(80, 10, 10, 1)])
        assert header(run.outputs[1])["proto_err"] == 1
        expect_counters(run, proto0=1)

    return Case("tvalid_low", "tvalid low on a candidate beat", [("slot", s) for s in slots],
                check)


def frame_faults():
    # index 23 is stream 2 beat 10
    event = cands({23: (200, 0, 0), 30: (100, 0, 400)})
    slots = gen.frame_sequence([event] * 4)
    slots[1] = header_tlast(slots[1], 0)
    slots[2] = valid_on_idle(slots[2], 1, 7, cand_word(500, 0, -400))
    slots[3] = set_tuser(slots[3], 2, 10)

    def check(run):
        for n, out in enumerate(run.outputs):
            flags = header(out)
            assert flags["proto_err"] == int(n > 0) and flags["align_err"] == 0
            if n < 3:
                expect_jets(out, [(200, 0, 0, 1), (100, 0, 400, 1)])
            else:
                expect_jets(out, [(100, 0, 400, 1)])
        expect_counters(run, proto0=1, proto1=1, proto2=1)

    return Case("frame_faults", "Header with tlast, tvalid on an idle beat, tuser mid-frame",
                [("slot", s) for s in slots], check)


# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
def datapath_reset():
    """aresetn low on cycles 154 to 191, in event 0's output frame, then an aligning header."""
    lists = [one_jet(n) for n in range(4)]
    steps = slots_of(lists, 10) + [("areset", 10, 38), ("read", "event", REG_EVENT, 30),
                                   ("read", "state", REG_STATE, 31)]
    steps += [("slot", s) for s in gen.frame_sequence([one_jet(n) for n in range(4, 6)], 50)]

    def check(run):
        # beats 0 to 4 of event 0 leave on cycles 150 to 154, the rest is cut
        assert run.model is None or run.model.frames[0]["cut"] == 155
        assert [header(d)["event"] for d in run.delivered] == [0, 1]
        assert [header(d)["bx"] for d in run.delivered] == [50, 56]
        assert run.reads["event"] == (0, False) and run.reads["state"] == (0, False)
        expect_jets(run.delivered[0], [(104, 0, 0, 1)])
        expect_jets(run.delivered[1], [(105, 0, 0, 1)])

    return Case("datapath_reset", "aresetn in mid-traffic and re-alignment", steps, check)


def register_reset_snapshot():
    """presetn on cycle 1 of an orbit start with COMMIT pending: the snapshot is taken."""
    slots = gen.frame_sequence([cands({0: (300, 0, 0)})] * 6, 0, 4)
    steps = configure(orbit_len=4) + [("slot", s) for s in slots[:3]]
    steps += [write(REG_SEED_THR, 500), write(REG_CTRL, CTRL_COMMIT), ("slot", slots[3]),
              ("slot", slots[4]), ("preset", 1, 1), ("read", "seed", REG_SEED_THR, None),
              ("read", "ctrl", REG_CTRL, None), ("read", "state", REG_STATE, None)]
    steps += [("slot", s) for s in slots[5:]]

    def check(run):
        assert [header(out)["epoch"] for out in run.outputs] == [1, 1, 1, 1, 0, 0]
        assert jets(run.outputs[4])[0] is None and jets(run.outputs[3])[0] is not None
        assert run.reads["seed"] == (20, False) and run.reads["ctrl"] == (0, False)
        assert run.reads["state"] == (2, False)

    return Case("register_reset_snapshot", "presetn on the snapshot cycle", steps, check)


ALL = (phi_wrap, equal_seeds, cone_edge, seed_threshold, overlap, thirteenth_seed,
       zero_thresholds, jet_saturation, full_back_to_back, px_saturation, sumet_saturation,
       zero_met, header_missing_orbit, aligning_pf1_missing, silent_source, commit_orbit_flag,
       unequal_headers, tlast_moved, tvalid_low, frame_faults, datapath_reset,
       register_reset_snapshot)


def all_cases():
    return [make() for make in ALL]
