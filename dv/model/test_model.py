# =============================================================================
# test_model.py : hand-worked checks of the reference model
# =============================================================================
import math
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from tqmodel import FULL, Config, EventSpec, Model, Sizes, build_trace, obj  # noqa: E402
from tqmodel import algo, config, geom, words  # noqa: E402
from tqmodel.gen import EventGen  # noqa: E402
from tqmodel import metrics  # noqa: E402


def run_one(event, cfg=None, **kwargs):
    trace = build_trace([event], orbit_len=4, **kwargs)
    result = Model(cfg or Config()).run(trace)
    return result, result.events[0], trace


def region_of(event_record, region):
    return event_record["regions"][region]


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
def test_tables():
    assert len(config.RECIP) == 64 and len(config.LOG2) == 64
    assert config.RECIP[0] == 254 and config.RECIP[63] == 129
    assert config.LOG2[0] == 1 and config.LOG2[63] == 64
    assert config.CDF_DEFAULT[:9] == [0, 51, 98, 140, 175, 202, 222, 235, 244]
    assert config.CDF_DEFAULT[12:] == [255] * 5
    assert config.RES_DEFAULT[0] == 8 and config.RES_DEFAULT[15] == 158
    assert Config().cone_violations() == []
    assert "2 R_had" in Config(r_had=37).cone_violations()
    assert "R_had + 2 R_em + 2 R_mu" in Config(r_mu=13).cone_violations()


# -----------------------------------------------------------------------------
# Regions
# -----------------------------------------------------------------------------
def regions_of(eta, phi, phi_ctr=0):
    return {r: core for r, _, _, core in geom.route(eta, phi, phi_ctr)}


def test_core_edges():
    # eta 0 is the first core point of row 1 and in the margin of row 0
    assert regions_of(0, 0) == {1: False, 4: True}
    assert regions_of(-1, 0) == {1: True, 4: False}
    # phi 80 belongs to column 2, -80 to column 1
    assert regions_of(100, 80) == {4: False, 5: True}
    assert regions_of(100, -80) == {3: False, 4: True}
    assert regions_of(100, 79) == {4: True, 5: False}


def test_margin_edges():
    # row 0 extends to eta 71, column 0 to phi -9
    assert regions_of(71, -200) == {0: False, 3: True}
    assert regions_of(72, -200) == {3: True}
    assert regions_of(-100, -9) == {0: False, 1: True}
    assert regions_of(-100, -8) == {1: True}
    # outer edges of the sector
    assert regions_of(647, 0) == {4: False}
    assert regions_of(648, 0) == {}
    assert regions_of(-648, 0) == {1: False}
    assert regions_of(-649, 0) == {}
    assert regions_of(0, 311) == {2: False, 5: False}
    assert regions_of(0, 312) == {}
    assert regions_of(0, -312) == {0: False, 3: False}


def test_corner_four_regions():
    assert set(regions_of(0, 80)) == {1, 2, 4, 5}


def test_phi_wrap():
    # sector centred at phi 700: global -700 is 40 past the centre
    assert regions_of(100, -700, 700) == {4: True, 5: False}
    assert regions_of(100, 719, 700) == {4: True, 5: False}
    assert geom.to_global(5, 100, 100, 700) == (388, -480)
    assert geom.to_global(3, 0, -152, -700) == (288, 428)
    assert geom.wrap(719) == 719 and geom.wrap(720) == -720 and geom.wrap(-721) == 719


def test_phi_wrap_output():
    event = EventSpec(trk=[[obj(100, 300, -700)], [], []])
    result, record, _ = run_one(event, Config(phi_ctr=700))
    word = result.frames[0].beats[0][1 + 8 * 4]
    assert words.decode_candidate(word[1])["phi"] == -700
    assert words.decode_candidate(word[1])["eta"] == 300


# -----------------------------------------------------------------------------
# Linking
# -----------------------------------------------------------------------------
def test_pion():
    # 30 GeV track, 10 GeV EM and 20 GeV hadronic deposits
    event = EventSpec(trk=[[obj(120, 288, 0)], [], []], em=[[obj(40, 290, 2)], []],
                      had=[[obj(80, 292, 4)], []])
    _, record, _ = run_one(event)
    info = region_of(record, 4)
    assert [c["id"] for c in info["charged"]] == [words.ID_CH_HAD]
    assert info["charged"][0]["pt"] == 120
    assert all(n is None for n in info["neutral_link"])
    assert info["links"]["merged"] == [40]


def test_photon_with_soft_track():
    # 20 GeV EM cluster, 2 GeV track at dR2 8, no hadronic cluster
    event = EventSpec(trk=[[obj(8, 290, 2)], [], []], em=[[obj(80, 288, 0)], []])
    result, record, _ = run_one(event, Config(c_med=-64))
    info = region_of(record, 4)
    photon = info["neutral_link"][15]
    assert photon["id"] == words.ID_PHOTON and photon["pt"] == 72
    # q = 64, d = 8: P = 128 * 254 = 32512, alpha = 192, x = 128, w = CDF[8]
    detail = info["puppi"][15]
    assert detail["acc"] == 32512 and detail["alpha"] == 192 and detail["x"] == 128
    assert detail["weight"] == 244
    assert info["neutral"][15]["pt"] == 68
    beats = result.frames[0].beats
    first = words.decode_candidate(beats[0][33][1])
    second = words.decode_candidate(beats[1][33][1])
    assert first == {"pt": 68, "eta": 288, "phi": 0, "id": 5, "weight": 244, "vtx": 0, "z0": 0}
    assert second == {"pt": 8, "eta": 290, "phi": 2, "id": 1, "weight": 255, "vtx": 1, "z0": 0}


def test_electron_next_to_neutral_hadron():
    event = EventSpec(trk=[[obj(80, 288, 0)], [], []], em=[[obj(84, 289, 1)], []],
                      had=[[obj(100, 298, 10)], []])
    _, record, _ = run_one(event, Config(c_med=-64))
    info = region_of(record, 4)
    assert info["charged"][0]["id"] == words.ID_ELECTRON
    assert info["neutral_link"][15] is None
    assert info["neutral_link"][0]["pt"] == 100
    # q = 6400, d = 200: m_q 200, f 36, RECIP 163, term 130400, alpha 320, x 192
    detail = info["puppi"][0]
    assert detail["acc"] == 130400 and detail["alpha"] == 320 and detail["x"] == 192
    assert detail["weight"] == 255 and info["neutral"][0]["pt"] == 99


def test_electron_band_edge():
    # |pT(e) - pT(t)| equal to res(pT(t)) is an electron, one more is not
    for em_pt, expect in ((98, words.ID_ELECTRON), (99, words.ID_CH_HAD)):
        event = EventSpec(trk=[[obj(80, 288, 0)], [], []], em=[[obj(em_pt, 289, 1)], []])
        _, record, _ = run_one(event)
        assert region_of(record, 4)["charged"][0]["id"] == expect


def test_track_above_calorimeter():
    event = EventSpec(trk=[[obj(200, 288, 0)], [], []], had=[[obj(60, 292, 0)], []],
                      em=[[obj(20, 288, 3)], []])
    _, record, _ = run_one(event)
    info = region_of(record, 4)
    assert info["charged"][0]["pt"] == 200
    assert all(n is None for n in info["neutral_link"])


def test_equal_distance_tie():
    # two hadronic clusters at dR2 100, the lower index (higher pT) wins
    event = EventSpec(trk=[[obj(40, 288, 0)], [], []],
                      had=[[obj(100, 298, 0)], [obj(60, 288, 10)]])
    _, record, _ = run_one(event)
    info = region_of(record, 4)
    assert info["links"]["had_of"] == [0]
    assert info["neutral_link"][0]["pt"] == 60
    assert info["neutral_link"][1]["pt"] == 60


def test_muons_share_track():
    event = EventSpec(trk=[[obj(100, 288, 0)], [obj(50, 300, 0)], []],
                      mu=[[obj(90, 290, 0, cycle=1), obj(95, 291, 0, cycle=2)]])
    _, record, _ = run_one(event)
    info = region_of(record, 4)
    assert info["links"]["muon_track"] == [0, None]
    assert [c["id"] for c in info["charged"]] == [words.ID_MUON, words.ID_CH_HAD]


def test_photon_threshold_and_merge():
    # EM at exactly EM_THR gives nothing, one above gives a photon
    for pt, expect in ((8, None), (9, 9)):
        event = EventSpec(em=[[obj(pt, 288, 0)], []])
        _, record, _ = run_one(event)
        photon = region_of(record, 4)["neutral_link"][15]
        assert (photon and photon["pt"]) == expect


# -----------------------------------------------------------------------------
# Truncation order
# -----------------------------------------------------------------------------
def test_truncation_order():
    tracks = [[], [], []]
    for k in range(24):
        tracks[k % 3].append(obj(50, 288, 0, cycle=1 + k // 3))
    tracks[2][-1] = obj(60, 288, 0, cycle=8)
    event = EventSpec(trk=tracks)
    _, record, _ = run_one(event)
    info = region_of(record, 4)
    kept = [(o["pt"], o["cycle"], o["link"]) for o in info["lists"]["trk"]]
    assert info["routed"]["trk"] == 24 and len(kept) == 22
    assert kept[0] == (60, 8, 2)
    assert kept[1:4] == [(50, 1, 0), (50, 1, 1), (50, 1, 2)]
    assert kept[-1] == (50, 7, 2)
    assert record["drops"]["trk"] == 2 and record["in_trunc"] == 1


# -----------------------------------------------------------------------------
# Reduced capacities
# -----------------------------------------------------------------------------
REDUCED = Sizes(ntrk=6, nhad=4, nem=4, nmu=1, nch=6, nne=8)


def test_sizes_rules():
    assert Sizes.from_defines("-DTQ_NTRK=6 -DTQ_NCH=6 -DTQ_NHAD=4 -DTQ_NEM=4 -DTQ_NMU=1 "
                              "-DTQ_NNE=8") == REDUCED
    assert Sizes.from_defines("") == FULL and FULL.capacity == algo.CAPACITY
    assert REDUCED.defines()[0] == "-DTQ_NTRK=6" and REDUCED.max_candidates == 14
    with pytest.raises(ValueError):
        Sizes(ntrk=6)
    with pytest.raises(ValueError):
        Sizes(nhad=4, nem=4)
    with pytest.raises(ValueError):
        Sizes.from_defines("-DTQ_NOUT=9")


def test_reduced_truncation():
    # eight tracks and two muons in region 4, the lowest pT beyond six dropped
    tracks = [[], [], []]
    for k in range(8):
        tracks[k % 3].append(obj(40 + 10 * (k % 4), 288 + 20 * k, 0, cycle=1 + k // 3))
    event = EventSpec(trk=tracks, mu=[[obj(30, 600, 40, cycle=1), obj(31, 600, -40, cycle=2)]])
    trace = build_trace([event], orbit_len=4)
    record = Model(sizes=REDUCED).run(trace).events[0]
    info = region_of(record, 4)
    kept = [(o["pt"], o["cycle"], o["link"]) for o in info["lists"]["trk"]]
    assert kept == [(70, 2, 0), (70, 3, 1), (60, 1, 2), (60, 3, 0), (50, 1, 1), (50, 2, 2)]
    assert [o["pt"] for o in info["lists"]["mu"]] == [31]
    assert record["drops"] == {"trk": 2, "had": 0, "em": 0, "mu": 1}
    assert record["in_trunc"] == 1
    assert len(info["charged"]) == 6 and len(info["neutral"]) == 8


def test_reduced_slots_and_ranks():
    # A 20 GeV hadron and a 20 GeV EM cluster 40 LSB from the track give the
    # neutral hadron in slot 0 and the photon in slot N_had = 4, so the global
    # indices are 6 and 10. Both weigh 255 and tie with the track at pT 79.
    event = EventSpec(trk=[[obj(79, 288, 0)], [], []], had=[[obj(80, 288, 40)], []],
                      em=[[obj(80, 288, -40)], []])
    cfg = Config(c_med=-512, c_irms=255)
    trace = build_trace([event], orbit_len=4)
    record = Model(cfg, sizes=REDUCED).run(trace).events[0]
    info = region_of(record, 4)
    assert [n is not None for n in info["neutral_link"]] == [True, False, False, False,
                                                             True, False, False, False]
    assert info["neutral_link"][4]["id"] == words.ID_PHOTON
    # q = 6241, d = 1600: m_q 195, f 36, RECIP 163, term 31785 >> 1, alpha 125, x 2538
    for slot in (0, 4):
        assert info["puppi"][slot]["acc"] == 15892 and info["puppi"][slot]["alpha"] == 125
        assert info["puppi"][slot]["weight"] == 255
    assert [(c["pt"], c["id"]) for c in info["ranked"]] == [
        (79, words.ID_CH_HAD), (79, words.ID_NE_HAD), (79, words.ID_PHOTON)]
    assert algo.rank_region(info["charged"], info["neutral"], REDUCED)[1] == 0


def test_reduced_never_truncates_output():
    gen = EventGen(21)
    events = [gen.at_capacity(REDUCED.capacity) for _ in range(4)] + [gen.full(), gen.overflow()]
    trace = build_trace(events, gaps=np.random.default_rng(22))
    result = Model(sizes=REDUCED).run(trace)
    for record in result.events[:len(events)]:
        for info in record["regions"]:
            assert all(len(info["lists"][k]) <= REDUCED.capacity[k] for k in REDUCED.capacity)
            assert len(info["charged"]) == len(info["lists"]["trk"])
            assert len(info["ranked"]) <= 14 and info["out_trunc"] == 0
    for record in result.events[:4]:
        assert not any(record["drops"].values())
        assert all({k: len(v) for k, v in info["lists"].items()} == REDUCED.capacity
                   for info in record["regions"])
    assert result.status["out_trunc"] == 0 and result.status["drop_trk"] > 0


# -----------------------------------------------------------------------------
# Vertex
# -----------------------------------------------------------------------------
def test_vertex_window():
    event = EventSpec(trk=[[obj(80, 288, 0, 20)], [obj(70, 300, 0, 21)], [obj(60, 310, 0, -20)]],
                      vtx_z0=0)
    _, record, _ = run_one(event)
    assert [c["vtx"] for c in region_of(record, 4)["charged"]] == [1, 0, 1]


@pytest.mark.parametrize("cycle, miss, late", [(0, 0, 0), (72, 0, 0), (73, 1, 1), (None, 1, 0)])
def test_vertex_cycles(cycle, miss, late):
    event = EventSpec(vtx_z0=33, vtx_cycle=cycle)
    result, record, _ = run_one(event)
    assert record["vtx_miss"] == miss
    assert result.frames[0].header["z0"] == (0 if miss else 33)
    assert result.status["vtx_late"] == late
    assert result.status["vtx_missing"] >= miss


def test_vertex_duplicate_and_unmatched():
    event = EventSpec(vtx_z0=5, vtx_cycle=3, extra_vtx=[(9, 7), (20, 0, 999)])
    result, record, _ = run_one(event)
    assert record["z0"] == 5
    assert result.status["vtx_dup"] == 1 and result.status["vtx_unmatched"] == 1


# -----------------------------------------------------------------------------
# PUPPI
# -----------------------------------------------------------------------------
def test_pair_term_exact_power():
    # q = 4096 (pT 64), d = 4: 1024 in 12 fractional bits
    q = 64 * 64
    e_q = algo.msb(q)
    m_q = (q << (27 - e_q)) >> 20
    assert m_q == 128
    assert algo.pair_term(e_q, m_q, 4) == 128 * 254 << (12 - 2 - 3)


def test_weight_interpolation():
    cdf = config.CDF_DEFAULT
    # A = 2^14 gives alpha 2 * 64 + LOG2[0] = 129, diff 193, x = 96
    weight, alpha, x = algo.weight_from_acc(1 << 14, -64, 32, cdf)
    assert alpha == 129 and x == 96
    assert weight == cdf[6] + (((cdf[7] - cdf[6]) * 0) >> 4)
    weight, _, x = algo.weight_from_acc(1 << 14, -64, 40, cdf)
    assert x == 120 and weight == cdf[7] + (((cdf[8] - cdf[7]) * 8) >> 4)
    assert algo.weight_from_acc(1 << 14, 129, 32, cdf)[0] == 0
    assert algo.weight_from_acc((1 << 36) - 1, -64, 255, cdf)[0] == cdf[16]


def test_forward_parameters():
    cfg = Config()
    assert algo.params(cfg, 4, 500 - 288)[3] is True
    assert algo.params(cfg, 4, 499 - 288)[3] is False
    assert algo.params(cfg, 0, -500 + 288)[3] is True


def test_ptcut():
    # residual below C_PTCUT gets weight 0 and leaves no candidate
    event = EventSpec(trk=[[obj(8, 290, 2)], [], []], em=[[obj(19, 288, 0)], []])
    cfg = Config(c_ptcut=12)
    _, record, _ = run_one(event, cfg)
    info = region_of(record, 4)
    assert info["neutral_link"][15]["pt"] == 11
    assert info["puppi"][15]["weight"] == 0 and info["neutral"][15]["pt"] == 0
    assert [c["id"] for c in info["ranked"]] == [words.ID_CH_HAD]


def test_float_weight_close():
    gen = EventGen(11)
    trace = build_trace([gen.pileup() for _ in range(20)])
    result = Model(mode="float").run(trace)
    error = metrics.weight_error(result)
    assert error["count"] > 100
    assert error["mae"] <= 1 / 64 and error["within"] >= 0.99


# -----------------------------------------------------------------------------
# Output frame
# -----------------------------------------------------------------------------
def test_frame_layout():
    tracks = [[obj(100 - k, -288 + 5 * k, -160, 0) for k in range(20)], [], []]
    event = EventSpec(trk=tracks, vtx_z0=0, vtx_cycle=5)
    result, record, trace = run_one(event)
    frame = result.frames[0]
    assert frame.header_cycle == trace.event_cycles[0] + 133
    assert frame.header == {"bx": 0, "orbit": 1, "vtx_miss": 0, "in_trunc": 0, "link_err": 0,
                            "epoch": 0, "z0": 0, "event": 0}
    for stream in range(3):
        beats = frame.beats[stream]
        assert beats[0][0] == 1 and beats[0][3] == 1
        assert [b[2] for b in beats] == [1 if b == 46 else 0 for b in range(48)]
        for region in range(6):
            assert all(beats[1 + 8 * region + k][0] == 1 for k in range(6))
        idle = [8 * r + 7 for r in range(5)] + [8 * r + 8 for r in range(5)] + [47]
        assert all(beats[b] == (0, 0, 0, 0) for b in idle)
    ranked = [words.decode_candidate(frame.beats[k % 3][1 + k // 3][1]) for k in range(18)]
    assert [c["pt"] for c in ranked] == list(range(100, 82, -1))
    assert record["regions"][0]["out_trunc"] == 2 and result.status["out_trunc"] == 2
    assert frame.beats[0][9] == (1, 0, 0, 0)


# -----------------------------------------------------------------------------
# Framing, alignment and resets
# -----------------------------------------------------------------------------
def test_framing_faults():
    base = [obj(40, 100, 0, cycle=c) for c in (3, 5)]
    event = EventSpec(trk=[list(base), list(base), list(base)], had=[list(base), list(base)],
                      em=[list(base), list(base)], mu=[list(base)],
                      faults={1: "no_header", 2: "extra_after_tlast", 3: "no_tlast",
                              4: "bad_bx", 5: "bad_orbit", 6: "header_mid"})
    result, record, _ = run_one(event)
    first = [p for (c, name, p, _) in result.increments if name == "proto_err" and c < 60]
    aligns = [p for (c, name, p, _) in result.increments if name == "align_err"]
    assert sorted(first) == [1, 2, 3, 6]
    assert sorted(aligns) == [4, 5]
    assert record["link_err"] == 1
    ports = {record["regions"][4]["lists"]["trk"][k]["link"] for k in range(4)}
    assert len(record["regions"][4]["lists"]["trk"]) == 4 and ports == {0, 2}
    assert len(record["regions"][4]["lists"]["em"]) == 4


def test_alignment_waits_for_orbit_flag():
    gen = EventGen(3)
    events = [gen.empty() for _ in range(6)]
    trace = build_trace(events, orbit_len=4)
    result = Model(Config(orbit_len=4)).run(trace)
    assert result.frames[0].header["event"] == 0
    assert [f.header["orbit"] for f in result.frames[:6]] == [1, 0, 0, 0, 1, 0]
    assert [f.header["bx"] for f in result.frames[:6]] == [0, 6, 12, 18, 0, 6]
    trace.ports[0] = {c: b for c, b in trace.ports[0].items() if c >= trace.event_cycles[1]}
    result = Model(Config(orbit_len=4)).run(trace)
    assert result.frames[0].header_cycle == trace.event_cycles[4] + 133


def test_reset_mid_event():
    gen = EventGen(4)
    events = [gen.pileup() for _ in range(10)]
    trace = build_trace(events, orbit_len=4)
    start = trace.event_cycles[1] + 20
    trace.resets = [(start, start + 5)]
    result = Model(Config(orbit_len=4)).run(trace)
    heads = [f.header_cycle - 133 for f in result.frames]
    assert heads[0] == trace.event_cycles[4]
    assert result.frames[0].header["event"] == 0
    assert result.events[0]["killed"] and result.events[1]["killed"]
    assert not any(name == "drop_trk" and c >= start for c, name, _, _ in result.increments
                   if c < trace.event_cycles[4])


def test_reset_cuts_frame():
    gen = EventGen(7)
    trace = build_trace([gen.pileup() for _ in range(8)], orbit_len=4)
    start = trace.event_cycles[0] + 133 + 20
    trace.resets = [(start, start)]
    result = Model(Config(orbit_len=4)).run(trace)
    frame = result.frames[0]
    assert frame.cut == start + 1
    assert all(frame.beats[s][b] == (0, 0, 0, 0) for s in range(3) for b in range(21, 48))
    assert frame.beats[0][0][0] == 1
    assert result.frames[1].header_cycle == trace.event_cycles[4] + 133


def test_commit_at_orbit_start():
    gen = EventGen(5)
    events = [gen.empty() for _ in range(9)]
    trace = build_trace(events, orbit_len=4)
    trace.writes = [(trace.event_cycles[1], {"z0_def": 50, "cdf.3": 141}, True)]
    result = Model(Config(orbit_len=4)).run(trace)
    epochs = [f.header["epoch"] for f in result.frames[:9]]
    assert epochs == [0, 0, 0, 0, 1, 1, 1, 1, 1]
    assert result.events[4]["cfg"].cdf[3] == 141
    misses = [f.header["z0"] for f in result.frames[:9] if f.header["vtx_miss"]]
    assert misses == []


def test_speed():
    import time
    gen = EventGen(6)
    trace = build_trace([gen.full() for _ in range(20)], gaps=np.random.default_rng(1))
    start = time.time()
    Model().run(trace)
    assert time.time() - start < 6.0


# -----------------------------------------------------------------------------
# Invariants and generator
# -----------------------------------------------------------------------------
def test_invariants_random():
    gen = EventGen(12)
    events = [gen.pileup() for _ in range(10)] + [gen.full(), gen.overflow(), gen.empty()]
    trace = build_trace(events, gaps=np.random.default_rng(4))
    result = Model().run(trace)
    for record in result.events[:len(events)]:
        for info in record["regions"]:
            assert len(info["charged"]) == min(info["routed"]["trk"], algo.NTRK)
            assert [c["index"] for c in info["charged"]] == list(range(len(info["charged"])))
            assert all(n is None or n["pt"] > 0 for n in info["neutral_link"])
            pts = [c["pt"] for c in info["ranked"]]
            assert pts == sorted(pts, reverse=True)
    for frame in result.frames:
        assert frame.header_cycle == trace.event_cycles[frame.header["event"]] + 133


def test_pileup_separation():
    gen = EventGen(13)
    trace = build_trace([gen.pileup() for _ in range(40)])
    result = Model(mode="float").run(trace)
    sep = metrics.separation(result, trace, skip_trivial=False)
    assert sep["pileup"] > 50 and sep["primary"] > 50
    assert sep["pileup_mean"] + 0.3 < sep["primary_mean"]


def test_case_files_current(tmp_path):
    import subprocess
    root = pathlib.Path(__file__).resolve().parents[2]
    subprocess.run([sys.executable, str(root / "scripts" / "gen_cases.py"), str(tmp_path)],
                   check=True)
    committed = sorted(p.name for p in (root / "dv" / "tests" / "cases").glob("*.json"))
    fresh = sorted(p.name for p in tmp_path.glob("*.json"))
    assert committed == fresh
    for name in fresh:
        assert (tmp_path / name).read_text() == (root / "dv" / "tests" / "cases" / name).read_text()


def test_case_files_run():
    from tqmodel.cases import load_case
    root = pathlib.Path(__file__).resolve().parents[2]
    for path in sorted((root / "dv" / "tests" / "cases").glob("*.json")):
        events, trace = load_case(path)
        result = Model().run(trace)
        expected = len(events) if not trace.resets else 0
        assert len(result.frames) >= expected, path.name


def test_case_link_basic():
    from tqmodel.cases import load_case
    root = pathlib.Path(__file__).resolve().parents[2]
    _, trace = load_case(root / "dv" / "tests" / "cases" / "link_basic.json")
    result = Model().run(trace)
    pion = result.events[0]["regions"][4]
    assert [c["id"] for c in pion["ranked"]] == [words.ID_CH_HAD]
    electron = result.events[1]["regions"][1]
    assert electron["charged"][0]["id"] == words.ID_ELECTRON
    tie = result.events[5]["regions"][5]
    assert tie["links"]["had_of"] == [0]
    assert tie["lists"]["had"][0]["cycle"] == 1
