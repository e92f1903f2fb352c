# =============================================================================
# test_jetmet_model.py : hand-worked checks of the tq_jetmet model
# =============================================================================
import math
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import jmmodel  # noqa: E402
from jmmodel import algo, cases, config, gen, metrics, words  # noqa: E402
from jmmodel.cases import header, jets, missing  # noqa: E402
from jmmodel.config import (  # noqa: E402
    CNT_ALIGN, CNT_JET_TRUNC, CNT_PROTO, CTRL_CLEAR, CTRL_COMMIT, CTRL_RESYNC, REG_CONE_R,
    REG_COUNT, REG_CTRL, REG_ERR, REG_ETA_MAX, REG_EVENT, REG_ID, REG_JET_THR, REG_LATENCY,
    REG_ORBIT, REG_ORBIT_LEN, REG_SEED_THR, REG_STATE, REG_VERSION)

def model(**kwargs):
    return jmmodel.JetMetModel(**kwargs)


def one(pt=100, eta=0, phi=0, index=0):
    out = [0] * 108
    out[index] = jmmodel.cand_word(pt, eta, phi)
    return out


def run_slots(m, lists, bx0=0, orbit_len=594, flags=0):
    return [m.slot(s) for s in gen.frame_sequence(lists, bx0, orbit_len, flags)]


def commit(m, rel=None, **fields):
    base = m.slot_cycle()
    cycle = None if rel is None or base is None else base + rel
    offsets = {"seed_thr": REG_SEED_THR, "cone_r": REG_CONE_R, "jet_thr": REG_JET_THR,
               "eta_max": REG_ETA_MAX, "orbit_len": REG_ORBIT_LEN}
    for name, value in fields.items():
        assert m.apb_write(offsets[name], value, cycle=cycle) is False
    assert m.apb_write(REG_CTRL, CTRL_COMMIT, cycle=cycle) is False


# -----------------------------------------------------------------------------
# Tables and words
# -----------------------------------------------------------------------------
def test_tables():
    assert config.SIN_TABLE[0] == 0 and config.SIN_TABLE[360] == 32768
    assert config.SIN_TABLE[120] == 16384
    # sin 18, 36, 54 and 72 degrees times 32768: 10125.9, 19260.6, 26509.9, 31164.2
    assert [config.SIN_TABLE[j] for j in (72, 144, 216, 288)] == [10126, 19261, 26510, 31164]
    assert config.ATAN_TABLE == [46080, 27203, 14373, 7296, 3662, 1833, 917, 458, 229, 115, 57,
                                 29, 14, 7, 4, 2]
    assert config.CORDIC_GAIN == 39797


def test_trig_quadrants():
    assert algo.trig(0) == (32768, 0)
    assert algo.trig(360) == (0, 32768)
    assert algo.trig(720) == (-32768, 0) and algo.trig(-720) == (-32768, 0)
    assert algo.trig(-360) == (0, -32768)
    assert algo.trig(100) == (config.SIN_TABLE[260], config.SIN_TABLE[100])
    assert algo.trig(460) == (-config.SIN_TABLE[100], config.SIN_TABLE[260])
    assert algo.trig(-620) == (-config.SIN_TABLE[260], -config.SIN_TABLE[100])
    assert algo.trig(-260) == (config.SIN_TABLE[100], -config.SIN_TABLE[260])
    # phi fields beyond 720 are taken modulo 1440
    assert algo.trig(800) == algo.trig(-640)
    assert algo.wrap(719) == 719 and algo.wrap(720) == -720 and algo.wrap(-1430) == 10


def test_cordic_hand():
    # (1600, 0) in 1/16 LSB is 100 LSB at angle 0
    assert algo.cordic(1600, 0)[:2] == (100, 0)
    assert algo.cordic(0, 0) == (0, 0, False)
    mag, angle, _ = algo.cordic(-1600, 1600)
    assert abs(mag - 141) <= 1 and angle == 540
    mag, angle, _ = algo.cordic(-1600, 0)
    assert mag == 100 and angle == -720


def test_met_small_vector_hand():
    # pt 1 at phi 359: C = S(1) = 143, Sn = S(359) = 32768, so AX = 143 and
    # AY = 32768, FX = (1024 - 143) >> 11 = 0, FY = -31744 >> 11 = -16
    assert config.SIN_TABLE[1] == 143 and config.SIN_TABLE[359] == 32768
    result = algo.met(one(1, 0, 359))
    assert (result["ax"], result["ay"], result["fx"], result["fy"]) == (143, 32768, 0, -16)
    assert (result["px"], result["py"], result["sumet"]) == (0, 1, 1)
    # CORDIC by hand: x 16, 24, 26, 27 over the first four steps, then y stays 0
    # and the angle sums to -87625; (27 * 39797 + 2^19) >> 20 = 1, (-87625 + 128) >> 8 = -342
    assert (result["met"], result["met_phi"]) == (1, -342)


def test_cand_word_layout():
    # pt 13:0, eta 25:14, phi 36:26, id 39:37, weight 47:40, vtx 48
    word = jmmodel.cand_word(0x1234, -2, -1, weight=0x5A, cid=1)
    assert word == 0x1234 | (0xFFE << 14) | (0x7FF << 26) | (1 << 37) | (0x5A << 40) | (1 << 48)
    assert words.decode_cand(word) == {"pt": 0x1234, "eta": -2, "phi": -1, "weight": 0x5A}


def test_frame_layout():
    cands = [jmmodel.cand_word(1 + i, 0, 0) for i in range(108)]
    slot = jmmodel.frame_from_candidates(77, 1, cands, flags=words.HDR_LINK_ERR | (1 << 40))
    for s in range(3):
        assert slot.streams[s][0] == (1, 77 | (1 << 12) | (1 << 15) | (1 << 40), 0, 1)
        assert [b for b in range(48) if slot.streams[s][b].tlast] == [46]
        assert [b for b in range(48) if not slot.streams[s][b].tvalid] == \
            [7, 8, 15, 16, 23, 24, 31, 32, 39, 40, 47]
    # region 4, rank 13: stream 1, beat 8 * 4 + 1 + 4
    assert slot.streams[1][37].tdata == cands[18 * 4 + 13]
    assert slot.candidates() == cands


def test_fault_helpers():
    slot = jmmodel.frame_from_candidates(5, 0, one())
    assert jmmodel.drop_header(slot, 2).streams[2][0].tvalid == 0
    assert jmmodel.corrupt_header(slot, 1, "bx").streams[1][0].tdata == 6
    assert jmmodel.corrupt_header(slot, 1, "orbit").streams[1][0].tdata == 5 | (1 << 12)
    moved = jmmodel.move_tlast(slot, 0, 45)
    assert [b for b in range(48) if moved.streams[0][b].tlast] == [45]
    assert jmmodel.clear_tvalid(slot, 0, 1).streams[0][1].tvalid == 0
    assert slot.streams[0][1].tvalid == 1


# -----------------------------------------------------------------------------
# Jets
# -----------------------------------------------------------------------------
def contributes(cand, eta_max=550):
    return cand["pt"] != 0 and cand["weight"] != 0 and abs(cand["eta"]) <= eta_max


def distance2(a, b):
    deta = min(abs(a["eta"] - b["eta"]), 128)
    dphi = abs(a["phi"] - b["phi"]) % 1440
    dphi = min(dphi, 1440 - dphi, 128)
    return deta * deta + dphi * dphi


def check_jet_properties(cand_list, cfg=None, nrank=18, njet=12):
    cfg = config.as_config(cfg)
    result = algo.jets(cand_list, cfg, nrank, njet)
    decoded = [words.decode_cand(w) for w in cand_list]
    claimed = {}
    seeds = []
    for jet in result["jets"]:
        if not jet["exists"]:
            continue
        seed = decoded[jet["seed"]]
        assert jet["seed"] in jet["members"]
        seeds.append(seed["pt"])
        assert seed["pt"] >= cfg.seed_thr
        for index in jet["members"]:
            assert index not in claimed, "slot in two jets"
            claimed[index] = jet["iteration"]
            assert contributes(decoded[index], cfg.eta_max) and index % 18 < nrank
            assert distance2(decoded[index], seed) <= cfg.cone_r ** 2
        total = sum(decoded[i]["pt"] for i in jet["members"])
        assert jet["pt"] == min(total, 65535) and jet["nconst"] == len(jet["members"])
        assert (jet["eta"], jet["phi"]) == (seed["eta"], seed["phi"])
    assert seeds == sorted(seeds, reverse=True)
    existing = [j["exists"] for j in result["jets"]]
    assert existing == sorted(existing, reverse=True), "a jet after an iteration without one"
    left = [i for i, c in enumerate(decoded) if contributes(c, cfg.eta_max) and i % 18 < nrank
            and i not in claimed and c["pt"] >= cfg.seed_thr]
    assert result["trunc"] == bool(left)
    if left:
        assert len(seeds) == njet
    out = [words.decode_jet(w) for w in result["words"]]
    pts = [j["pt"] for j in out if j["pt"]]
    assert pts == sorted(pts, reverse=True)
    assert all(p >= cfg.jet_thr for p in pts) and len(pts) <= njet
    assert all(w == 0 for w in result["words"][njet:])
    return result


@pytest.mark.parametrize("seed", range(4))
def test_jet_properties_random(seed):
    source = gen.CandGen(seed)
    for _ in range(40):
        check_jet_properties(source.random())
        check_jet_properties(source.full())
        count = int(source.rng.integers(1, 43))
        result = check_jet_properties(source.seeds(count))
        assert sum(j["exists"] for j in result["jets"]) == min(count, 12)
        assert result["trunc"] == (count > 12)
        check_jet_properties(source.random(), {"seed_thr": 0, "jet_thr": 0, "cone_r": 127})
        check_jet_properties(source.full(), {"cone_r": 5}, nrank=6, njet=4)


def test_jet_properties_pfc():
    slots, result = gen.pfc_slots(6, 11, n_pu=40, n_jets=3)
    assert len(slots) == 6
    m = model()
    for n, slot in enumerate(slots):
        out = m.slot(slot)
        assert out is not None
        flags = header(out)
        assert flags["event"] == n and flags["align_err"] == 0 and flags["proto_err"] == 0
        check_jet_properties(slot.candidates())
    assert any(jets(e["words"])[0] for e in m.events)


def test_empty_frame():
    m = model()
    out = run_slots(m, [[0] * 108])[0]
    assert out[1:] == [0] * 14
    assert header(out)["jet_trunc"] == 0 and header(out)["met_sat"] == 0


def test_seed_zero_threshold_single_jet():
    result = algo.jets(one(5, 3, 4, index=70), {"seed_thr": 0, "jet_thr": 0})
    assert [j["exists"] for j in result["jets"]] == [True] + [False] * 11
    assert jets([0] + result["words"] + [0, 0]) == [(5, 3, 4, 1)] + [None] * 11


def test_reduced_sizes():
    # rank 6 of region 0 is ignored at NRANK 6, five separated seeds give four jets
    cands = [0] * 108
    for j in range(5):
        eta, phi = gen.seed_position(j)
        cands[18 * j] = jmmodel.cand_word(1000 - j, eta, phi)
    cands[6] = jmmodel.cand_word(3000, 0, 700)
    m = model(nrank=6, njet=4)
    out = run_slots(m, [cands])[0]
    assert jets(out) == [(1000 - j, *gen.seed_position(j), 1) for j in range(4)] + [None] * 8
    assert header(out)["jet_trunc"] == 1
    assert missing(out)["sumet"] == sum(1000 - j for j in range(5))
    full = model()
    assert jets(run_slots(full, [cands])[0])[0] == (3000, 0, 700, 1)


# -----------------------------------------------------------------------------
# Missing energy
# -----------------------------------------------------------------------------
def test_met_double_hand():
    cands = [jmmodel.cand_word(100, 0, 0), jmmodel.cand_word(100, 0, 360)] + [0] * 106
    mag, angle = jmmodel.met_double(cands, 550)
    assert mag == pytest.approx(100 * math.sqrt(2)) and angle == pytest.approx(-540)
    # eta beyond ETA_MAX does not contribute
    assert jmmodel.met_double(cands, -1) == (0.0, 0.0)


def test_sums_against_plain():
    source = gen.CandGen(21)
    for _ in range(200):
        cands = source.random()
        decoded = [words.decode_cand(w) for w in cands]
        used = [c for c in decoded if contributes(c)]
        result = algo.met(cands)
        plain = sum(c["pt"] for c in used)
        if plain <= 65535:
            assert result["sumet"] == plain
        fx = sum(c["pt"] * math.cos(c["phi"] * math.pi / 720) for c in used)
        fy = sum(c["pt"] * math.sin(c["phi"] * math.pi / 720) for c in used)
        if abs(fx) < 32000:
            assert abs(result["px"] - fx) <= 1
        if abs(fy) < 32000:
            assert abs(result["py"] - fy) <= 1


def test_met_accuracy():
    source = gen.CandGen(5)
    lists = [source.pileup(full_phi=True, n_hard=int(source.rng.integers(0, 2)))
             for _ in range(1500)]
    lists += [source.pileup() for _ in range(300)]
    result = metrics.met_accuracy(lists)
    assert result["count"] > 1000, metrics.summary(result)
    assert result["within"] == 1.0, metrics.summary(result)


def test_float_mode():
    source = gen.CandGen(8)
    lists = [source.pileup(full_phi=True) for _ in range(20)]
    bit, flt = model(), model(mode="float")
    for a, b in zip(run_slots(bit, lists), run_slots(flt, lists)):
        assert a[:13] == b[:13]
        x, y = missing(a), missing(b)
        assert abs(x["met"] - y["met"]) <= 0.01 * y["met"] + 1
        assert abs(metrics.angle_error(x["met_phi"], y["met_phi"])) <= 2


# -----------------------------------------------------------------------------
# Alignment and counters
# -----------------------------------------------------------------------------
def test_alignment_needs_orbit_header():
    m = model()
    assert m.slot(jmmodel.frame_from_candidates(100, 0, one())) is None
    assert m.slot(jmmodel.Slot.idle()) is None
    assert not m.aligned
    outs = [m.slot(jmmodel.frame_from_candidates(bx, orbit, one()))
            for bx, orbit in ((4093, 1), (3, 0), (9, 0))]
    assert [(header(o)["bx"], header(o)["orbit"], header(o)["event"]) for o in outs] == \
        [(4093, 1, 0), (3, 0, 1), (9, 0, 2)]
    assert [header(o)["align_err"] for o in outs] == [0, 0, 0]


def test_aligning_header_off_beat_zero():
    m = model()
    slot = jmmodel.set_beat(jmmodel.Slot.idle(), 0, 5, (1, 1 << 12, 0, 1))
    with pytest.raises(ValueError):
        m.slot(slot)


def test_counters_never_follow_headers():
    # after alignment the headers keep BX 40 and ORBIT set; the output does not
    m = model()
    outs = [m.slot(jmmodel.frame_from_candidates(40, 1, one())) for _ in range(3)]
    assert [header(o)["bx"] for o in outs] == [40, 46, 52]
    assert [header(o)["orbit"] for o in outs] == [1, 0, 0]
    assert [header(o)["align_err"] for o in outs] == [0, 1, 1]
    assert m.counters_at(m.slot_cycle() + 3)[:3] == [2, 2, 2]


def test_orbit_length_and_registers():
    m = model()
    commit(m, orbit_len=4)
    outs = run_slots(m, [one()] * 10, 30, 4)
    assert [header(o)["orbit"] for o in outs] == [1, 0, 0, 0, 1, 0, 0, 0, 1, 0]
    assert [header(o)["bx"] for o in outs] == [30, 36, 42, 48] * 2 + [30, 36]
    assert all(header(o)["align_err"] == 0 and header(o)["epoch"] == 1 for o in outs)
    assert m.apb_read(REG_EVENT) == (9, False)
    assert m.apb_read(REG_ORBIT) == (2, False)
    assert m.apb_read(REG_STATE) == (3, False)


def test_new_orbit_length_from_snapshot_orbit():
    # 4-event orbits from event 0; ORBIT_LEN 5 committed in event 5 takes the orbit of event 8
    m = model()
    commit(m, orbit_len=4)
    starts = []
    for n in range(20):
        if n == 6:
            commit(m, orbit_len=5)
        out = m.slot(jmmodel.frame_from_candidates(0, 1 if n == 0 else 0, one()))
        if header(out)["orbit"]:
            starts.append(n)
    assert starts == [0, 4, 8, 13, 18]
    assert [e["epoch"] for e in m.events[7:9]] == [1, 0]


def test_snapshot_rules():
    m = model()
    commit(m, seed_thr=30, orbit_len=4)
    run_slots(m, [one()], 0, 4)
    assert m.epoch == 1 and m.banks[1].seed_thr == 30 and m.apb_read(REG_CTRL) == (0, False)

    # staging refused while COMMIT is set, cleared COMMIT cancels
    commit(m, seed_thr=40)
    assert m.apb_write(REG_SEED_THR, 50) is True
    assert m.apb_read(REG_SEED_THR) == (40, False)
    assert m.apb_write(REG_CTRL, 0) is False
    assert m.apb_write(REG_SEED_THR, 50) is False
    for bx in (6, 12, 18):
        m.slot(jmmodel.frame_from_candidates(bx, 0, one()))
    out = m.slot(jmmodel.frame_from_candidates(0, 1, one()))
    assert header(out)["epoch"] == 1 and m.banks[0].seed_thr == 20

    # COMMIT before the orbit start of event 8; on its cycle 1 a staging write
    # is refused, COMMIT reads 1, STATE already shows the new epoch 0 and a COMMIT write is
    # taken after the snapshot
    assert m.apb_write(REG_SEED_THR, 60) is False
    for bx in (6, 12, 18):
        m.slot(jmmodel.frame_from_candidates(bx, 0, one()))
    assert m.apb_write(REG_CTRL, CTRL_COMMIT) is False
    out = m.slot(jmmodel.frame_from_candidates(0, 1, one()))
    h = m.slot_cycle()
    assert header(out)["epoch"] == 0 and m.banks[0].seed_thr == 60
    assert m.apb_read(REG_CTRL, cycle=h + 1) == (1, False)
    assert m.apb_read(REG_STATE, cycle=h + 1) == (2, False)
    assert m.apb_write(REG_JET_THR, 70, cycle=h + 1) is True
    assert m.apb_write(REG_CTRL, CTRL_COMMIT, cycle=h + 1) is False
    assert m.apb_read(REG_STATE, cycle=h + 2) == (2, False)
    assert m.apb_read(REG_CTRL, cycle=h + 2) == (1, False)

    # COMMIT cleared on the snapshot cycle does not cancel it; a staging write
    # on the next cycle is taken
    for bx in (6, 12, 18):
        m.slot(jmmodel.frame_from_candidates(bx, 0, one()))
    out = m.slot(jmmodel.frame_from_candidates(0, 1, one()))
    h = m.slot_cycle()
    assert header(out)["epoch"] == 1
    assert m.apb_write(REG_CTRL, 0, cycle=h + 1) is False
    assert m.apb_write(REG_JET_THR, 70, cycle=h + 2) is False
    assert m.apb_read(REG_JET_THR) == (70, False)


def test_apb_map():
    m = model()
    expected = {REG_ID: 0x54514A4D, REG_LATENCY: 150, REG_CTRL: 0, REG_STATE: 0, REG_EVENT: 0,
                REG_ORBIT: 0, REG_ERR: 0, REG_VERSION: 0x100, REG_SEED_THR: 20, REG_CONE_R: 92,
                REG_JET_THR: 60, REG_ETA_MAX: 550, REG_ORBIT_LEN: 594}
    for offset, value in expected.items():
        assert m.apb_read(offset) == (value, False)
    for i in range(9):
        assert m.apb_read(REG_COUNT + 4 * i) == (0, False)
    assert m.apb_read(0x003) == (0x54514A4D, False)
    assert m.apb_read(0x006) == (150, False)
    for offset in (0x00C, 0x024, 0x0FC, 0x114, 0x224, 0xFFC):
        assert m.apb_read(offset) == (0, True)
        assert m.apb_write(offset, 1) is True
    for offset in (REG_ID, REG_LATENCY, REG_STATE, REG_EVENT, REG_ORBIT, REG_VERSION):
        assert m.apb_write(offset, 0) is True
    assert m.apb_read(REG_ID) == (0x54514A4D, False)


def test_apb_limits_and_strobes():
    m = model()
    assert m.apb_write(REG_CONE_R, 128) is True
    assert m.apb_write(REG_CONE_R, 127) is False
    assert m.apb_write(REG_CONE_R, 0x80, strb=0x2) is False
    assert m.apb_read(REG_CONE_R) == (127, False)
    assert m.apb_write(REG_ORBIT_LEN, 3) is True
    assert m.apb_write(REG_ORBIT_LEN, 0, strb=0x3) is True
    # 594 is 0x252; byte 0 alone gives 0x203 = 515
    assert m.apb_write(REG_ORBIT_LEN, 3, strb=0x1) is False
    assert m.apb_read(REG_ORBIT_LEN) == (515, False)
    # byte 1 alone with 0 leaves 0x003, below the limit
    assert m.apb_write(REG_ORBIT_LEN, 0, strb=0x2) is True
    assert m.apb_write(REG_ORBIT_LEN, 4) is False
    assert m.apb_write(REG_SEED_THR, 0xFFFFFFFF) is False
    assert m.apb_read(REG_SEED_THR) == (0x3FFF, False)
    assert m.apb_write(REG_SEED_THR, 0x0, strb=0x2) is False
    assert m.apb_read(REG_SEED_THR) == (0xFF, False)
    assert m.apb_write(REG_CTRL, CTRL_COMMIT | CTRL_CLEAR, strb=0x2) is False
    assert m.apb_read(REG_CTRL) == (0, False)
    assert m.apb_write(REG_CTRL, CTRL_COMMIT | CTRL_CLEAR) is False
    assert m.apb_read(REG_CTRL) == (1, False)


def test_counter_cycles():
    m = model()
    run_slots(m, [one()])
    slot = jmmodel.corrupt_header(jmmodel.frame_from_candidates(6, 0, one()), 1, "bx")
    slot = jmmodel.clear_tvalid(slot, 2, 10)
    m.slot(slot)
    h = m.slot_cycle()
    assert m.apb_read(REG_COUNT + 4, cycle=h + 2)[0] == 0
    assert m.apb_read(REG_COUNT + 4, cycle=h + 3)[0] == 1
    assert m.apb_read(REG_ERR, cycle=h + 4)[0] == 0b10
    assert m.apb_read(REG_COUNT + 4 * 5, cycle=h + 12)[0] == 0
    assert m.apb_read(REG_COUNT + 4 * 5, cycle=h + 13)[0] == 1
    assert m.apb_read(REG_ERR, cycle=h + 13)[0] == 0b100010


def test_counter_jet_trunc_cycle():
    cands = [0] * 108
    for j in range(13):
        cands[j] = jmmodel.cand_word(100 + j, *gen.seed_position(j))
    m = model()
    run_slots(m, [cands, [0] * 108, [0] * 108, [0] * 108])
    h0 = m.slot_cycle() - 3 * 48
    assert m.apb_read(REG_COUNT + 4 * CNT_JET_TRUNC, cycle=h0 + 150) == (0, False)
    assert m.apb_read(REG_COUNT + 4 * CNT_JET_TRUNC, cycle=h0 + 151) == (1, False)


def test_idle_beat_47_reaches_next_slot():
    m = model()
    run_slots(m, [one()])
    h = m.slot_cycle()
    slot = jmmodel.valid_on_idle(jmmodel.frame_from_candidates(6, 0, one()), 0, 47)
    m.slot(slot)
    assert m.counters_at(h + 48 + 49)[CNT_PROTO] == 0
    assert m.counters_at(h + 48 + 50)[CNT_PROTO] == 1


def test_clear_meets_increment():
    # alignment errors of s_pf1 reach the counter on cycle 2 of events 1 to 3
    slots = [jmmodel.frame_from_candidates(0, 1, one())]
    for bx in (6, 12, 18):
        slots.append(jmmodel.drop_header(jmmodel.frame_from_candidates(bx, 0, one()), 1))
    m = model()
    m.slot(slots[0])
    m.slot(slots[1])
    h = m.slot_cycle()
    # CTRL.CLEAR on the increment's cycle keeps the increment
    assert m.apb_write(REG_CTRL, CTRL_CLEAR, cycle=h + 2) is False
    assert m.apb_read(REG_COUNT + 4, cycle=h + 3) == (1, False)
    assert m.apb_read(REG_ERR, cycle=h + 4) == (0b10, False)
    assert m.apb_read(REG_CTRL, cycle=h + 5) == (0, False)
    # a counter clear after it, and an ERR clear on the next increment's cycle
    assert m.apb_write(REG_COUNT + 4, 1, cycle=h + 10) is False
    assert m.apb_read(REG_COUNT + 4, cycle=h + 11) == (0, False)
    assert m.apb_read(REG_ERR, cycle=h + 12) == (0b10, False)
    m.slot(slots[2])
    h = m.slot_cycle()
    assert m.apb_write(REG_ERR, 0b10, cycle=h + 2) is False
    assert m.apb_read(REG_ERR, cycle=h + 3) == (0b10, False)
    assert m.apb_read(REG_COUNT + 4, cycle=h + 3) == (1, False)
    assert m.apb_write(REG_ERR, 0b10, cycle=h + 4) is False
    assert m.apb_read(REG_ERR, cycle=h + 5) == (0, False)
    assert m.apb_read(REG_COUNT + 4, cycle=h + 5) == (1, False)
    # a counter write needs bit 0 in byte 0, an ERR write only clears its ones
    assert m.apb_write(REG_COUNT + 4, 0x100, cycle=h + 6) is False
    assert m.apb_write(REG_COUNT + 4, 1, strb=0x2, cycle=h + 7) is False
    assert m.apb_read(REG_COUNT + 4, cycle=h + 8) == (1, False)
    m.slot(slots[3])
    h = m.slot_cycle()
    assert m.apb_write(REG_ERR, 0b1, cycle=h + 10) is False
    assert m.apb_write(REG_ERR, 0b10, strb=0x2, cycle=h + 11) is False
    assert m.apb_read(REG_ERR, cycle=h + 12) == (0b10, False)
    assert m.apb_read(REG_COUNT + 4, cycle=h + 12) == (2, False)


def test_counter_saturation():
    m = model()
    run_slots(m, [one()])
    # preload counter 1 close to its limit, then three alignment errors
    m._count(m.slot_cycle() + 1, 1, (1 << 32) - 3)
    for bx in (6, 12, 18):
        m.slot(jmmodel.drop_header(jmmodel.frame_from_candidates(bx, 0, one()), 1))
    assert m.apb_read(REG_COUNT + 4) == ((1 << 32) - 1, False)
    assert m.apb_read(REG_ERR) == (0b10, False)


# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
def test_datapath_reset_keeps_registers():
    m = model()
    commit(m, seed_thr=500, orbit_len=4)
    outs = run_slots(m, [one(300)] * 3, 0, 4)
    assert jets(outs[0])[0] is None and header(outs[0])["epoch"] == 1
    slot = jmmodel.drop_header(jmmodel.frame_from_candidates(18, 0, one(300)), 0)
    m.slot(slot)
    h = m.slot_cycle()
    assert m.apb_write(REG_SEED_THR, 25, cycle=h + 1) is False
    # aresetn on cycle 2 of event 3 keeps its alignment error, drops the rest
    cut = m.datapath_reset(cycle=h + 2)
    assert [f["event"] for f in cut] == [0, 1, 2, 3]
    assert m.apb_read(REG_EVENT, cycle=h + 3) == (0, False)
    assert m.apb_read(REG_STATE, cycle=h + 4) == (1, False)
    assert m.counters_at(h + 1000)[CNT_ALIGN] == 1
    assert m.apb_read(REG_SEED_THR) == (25, False)
    # the next header without ORBIT is ignored, the one with ORBIT aligns
    assert m.slot(jmmodel.frame_from_candidates(24, 0, one(300))) is None
    out = m.slot(jmmodel.frame_from_candidates(50, 1, one(300)))
    flags = header(out)
    assert (flags["event"], flags["bx"], flags["epoch"]) == (0, 50, 1)
    assert jets(out)[0] is None
    assert m.banks[1].seed_thr == 500


def test_datapath_reset_drops_later_increments():
    m = model()
    run_slots(m, [one()])
    slot = jmmodel.clear_tvalid(jmmodel.frame_from_candidates(6, 0, one()), 0, 10)
    m.slot(slot)
    h = m.slot_cycle()
    m.datapath_reset(cycle=h + 11)
    assert m.counters_at(h + 1000)[CNT_PROTO] == 0
    m2 = model()
    run_slots(m2, [one()])
    m2.slot(slot)
    m2.datapath_reset(cycle=m2.slot_cycle() + 12)
    assert m2.counters_at(m2.slot_cycle() + 1000)[CNT_PROTO] == 1


@pytest.mark.parametrize("rel, aligns", [(46, True), (47, True), (48, False), (49, False)])
def test_header_after_reset(rel, aligns):
    m = model()
    run_slots(m, [one()])
    m.datapath_reset(cycle=m.slot_cycle() + rel)
    out = m.slot(jmmodel.frame_from_candidates(7, 1, one()))
    assert (out is not None) == aligns
    if aligns:
        assert header(out)["event"] == 0 and header(out)["bx"] == 7


def test_resync():
    m = model()
    run_slots(m, [one()] * 2)
    h = m.slot_cycle()
    assert m.apb_write(REG_CTRL, CTRL_RESYNC, cycle=h + 10) is False
    assert m.apb_read(REG_CTRL, cycle=h + 11) == (0, False)
    assert m.apb_read(REG_STATE, cycle=h + 11) == (2, False)
    assert m.apb_read(REG_STATE, cycle=h + 12) == (0, False)
    assert [f["cut"] for f in m.frames] == [150, 198]
    # a resync on the last cycle before the next header leaves that header aligning
    out = m.slot(jmmodel.frame_from_candidates(9, 1, one()))
    assert header(out)["event"] == 0
    h = m.slot_cycle()
    assert m.apb_write(REG_CTRL, CTRL_RESYNC, cycle=h + 48) is False
    assert m.slot(jmmodel.frame_from_candidates(15, 1, one())) is None
    assert header(m.slot(jmmodel.frame_from_candidates(21, 1, one())))["event"] == 0


def test_register_reset():
    m = model()
    commit(m, seed_thr=500)
    run_slots(m, [one(300)])
    m.slot(jmmodel.drop_header(jmmodel.frame_from_candidates(6, 0, one(300)), 2))
    h = m.slot_cycle()
    assert m.apb_write(REG_JET_THR, 10, cycle=h + 1) is False
    assert m.apb_write(REG_CTRL, CTRL_COMMIT, cycle=h + 1) is False
    # presetn on the increment's cycle loses it
    m.register_reset(cycle=h + 2)
    assert m.apb_read(REG_JET_THR) == (60, False)
    assert m.apb_read(REG_CTRL) == (0, False)
    assert m.apb_read(REG_COUNT + 8) == (0, False) and m.apb_read(REG_ERR) == (0, False)
    out = m.slot(jmmodel.frame_from_candidates(12, 0, one(300)))
    assert header(out)["epoch"] == 1 and jets(out)[0] is None and m.aligned
    assert m.apb_read(REG_STATE) == (3, False)
    # presetn the cycle before an increment keeps it
    m.slot(jmmodel.drop_header(jmmodel.frame_from_candidates(18, 0, one(300)), 2))
    m.register_reset(cycle=m.slot_cycle() + 1)
    assert m.apb_read(REG_COUNT + 8) == (1, False)
    # no access completes while presetn is low
    m.slot(jmmodel.frame_from_candidates(24, 0, one(300)))
    m.register_reset(cycle=m.slot_cycle() + 20, length=5)
    with pytest.raises(ValueError):
        m.apb_write(REG_JET_THR, 1, cycle=m.slot_cycle() + 22)
    assert m.apb_write(REG_JET_THR, 1, cycle=m.slot_cycle() + 25) is False


def test_both_resets():
    m = model()
    commit(m, seed_thr=500)
    outs = run_slots(m, [one(300)] * 2)
    assert header(outs[0])["epoch"] == 1
    m.both_reset()
    assert m.apb_read(REG_STATE) == (0, False)
    out = run_slots(m, [one(300)], 6)[0]
    assert header(out)["epoch"] == 0 and jets(out)[0] == (300, 0, 0, 1)
    assert m.banks[0].seed_thr == m.banks[1].seed_thr == 20


def test_m_jet_beats():
    m = model()
    out = run_slots(m, [one()])[0]
    beats = [m.m_jet(150 + b) for b in range(48)]
    assert [b.tvalid for b in beats] == [1] * 15 + [0] * 33
    assert [b.tuser for b in beats] == [1] + [0] * 47
    assert [b.tlast for b in beats] == [0] * 14 + [1] + [0] * 33
    assert [b.tdata for b in beats[:15]] == out and m.m_jet(149).tvalid == 0


def test_aligned_slots_every_48_cycles():
    m = model()
    run_slots(m, [one()])
    with pytest.raises(ValueError):
        m.slot(jmmodel.frame_from_candidates(6, 0, one()), cycle=m.slot_cycle() + 49)
    with pytest.raises(ValueError):
        m.apb_write(REG_SEED_THR, 1, cycle=m.slot_cycle() + 60)


# -----------------------------------------------------------------------------
# Directed cases
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("make", cases.ALL, ids=[f.__name__ for f in cases.ALL])
def test_directed_case(make):
    case = make()
    run = cases.run_case(case)
    case.check(run)
