# =============================================================================
# test_pvfind_model.py : self-checks of the tq_pvfind model
# =============================================================================
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from pvmodel import (PvConfig, PvModel, decode_vertex, find_vertex, gen,  # noqa: E402
                     round_half_up, vertex_word, z0_double)
from pvmodel.config import (CNT_ALIGN, CNT_NO_VTX, CNT_PROTO, CNT_TRK_SEL,  # noqa: E402
                            CNT_VTX_SENT, CTRL_CLEAR, CTRL_COMMIT, CTRL_RESYNC, REG_COUNT,
                            REG_CTRL, REG_ERR, REG_EVENT, REG_ORBIT_LEN, REG_PT_MIN,
                            REG_REF_PORT, REG_STATE, REG_WINDOW)
from pvmodel.model import histogram  # noqa: E402

FULL = PvConfig()
LAYOUT = PvConfig(bin_shift=5)


def trk(pt, z0, eta=0):
    return {"pt": pt, "eta": eta, "z0": z0}


def in_bin(b, pt, cfg=FULL, offset=0):
    return trk(pt, (b << cfg.bin_shift) - 512 + offset)


# -----------------------------------------------------------------------------
# Vertex arithmetic
# -----------------------------------------------------------------------------
def test_latency():
    assert FULL.latency == 63
    assert LAYOUT.latency == 64
    assert (FULL.nbin, LAYOUT.nbin) == (256, 32)


def test_worked_window():
    # H[100..102] = 10, 20, 30: N = 80, q = floor(320 / 60) = 5, z0 = 400 - 510 + 5;
    # double: (10 * -110.5 + 20 * -106.5 + 30 * -102.5) / 60 = -105.17
    tracks = [in_bin(100, 10), in_bin(101, 20), in_bin(102, 30)]
    v = find_vertex(tracks, FULL)
    assert (v.found, v.peak, v.s, v.n, v.q, v.z0, v.sum) == (True, 100, 60, 80, 5, -105, 60)
    assert z0_double(tracks, FULL) == pytest.approx(-6310 / 60)


@pytest.mark.parametrize("cfg", [FULL, LAYOUT], ids=["full", "layout"])
@pytest.mark.parametrize("window", [1, 2, 3, 4])
def test_z0_matches_double(cfg, window):
    cfg = cfg.updated(window=window)
    rng = np.random.default_rng(100 + window + cfg.bin_shift)
    for _ in range(400):
        centre = int(rng.integers(0, cfg.nbin))
        tracks = []
        for _ in range(int(rng.integers(1, 40))):
            b = int(np.clip(centre + rng.integers(-3, 4), 0, cfg.nbin - 1))
            z0 = (b << cfg.bin_shift) - 512 + int(rng.integers(0, 1 << cfg.bin_shift))
            tracks.append(trk(int(rng.integers(cfg.pt_min, 3000)), z0))
        v = find_vertex(tracks, cfg)
        assert v.found
        assert v.z0 == round_half_up(z0_double(tracks, cfg))
        assert 0 <= v.q <= (window - 1) << cfg.bin_shift


def test_halves_round_up():
    # equal weight in bins 10 and 11 of W = 2: q = 2, z0 = 40 - 510 + 2
    # the centres are -470.5 and -466.5, so the mean -468.5 rounds up
    tracks = [in_bin(10, 100), in_bin(11, 100)]
    cfg = FULL.updated(window=2)
    assert z0_double(tracks, cfg) == -468.5
    assert find_vertex(tracks, cfg).z0 == -468


def test_tie_lower_bin():
    tracks = [in_bin(40, 100), in_bin(200, 100)]
    v = find_vertex(tracks, FULL.updated(window=1))
    assert (v.peak, v.z0) == (40, 4 * 40 - 510)
    # two equal windows of three bins
    tracks = [in_bin(b, 50) for b in (60, 61, 62, 150, 151, 152)]
    assert find_vertex(tracks, FULL).peak == 60


def test_edges():
    assert find_vertex([trk(100, -512), trk(100, -509)], FULL).z0 == -510
    assert find_vertex([trk(100, 511), trk(100, 508)], FULL).z0 == 510
    assert find_vertex([trk(100, -512)], LAYOUT).z0 == -496
    assert find_vertex([trk(100, 511)], LAYOUT).z0 == 496
    # the top window runs past the last bin, which counts as zero
    tracks = [in_bin(254, 10), in_bin(255, 30)]
    v = find_vertex(tracks, FULL)
    assert (v.peak, v.s, v.n) == (253, 40, 70)
    v = find_vertex(tracks, FULL.updated(window=2))
    assert (v.peak, v.s, v.n) == (254, 40, 30)
    assert v.z0 == round_half_up(z0_double(tracks, FULL.updated(window=2)))


def test_selection():
    cfg = FULL
    assert histogram([trk(8, 0)], cfg)[128] == 8
    assert sum(histogram([trk(7, 0)], cfg)) == 0
    assert histogram([trk(5000, 0)], cfg)[128] == 512
    assert sum(histogram([trk(100, 0, 550), trk(100, 0, -550)], cfg)) == 200
    assert sum(histogram([trk(100, 0, 551), trk(100, 0, -551)], cfg)) == 0
    # |ETA| is taken at 13 bits, so -2048 fails even the largest ETA_MAX
    assert sum(histogram([trk(100, 0, -2048)], cfg.updated(eta_max=4095))) == 100
    assert sum(histogram([trk(100, 0, -2048)], cfg.updated(eta_max=2047))) == 0


def test_empty_and_peak_min():
    assert not find_vertex([], FULL).found
    v = find_vertex([trk(20, 0)], FULL.updated(peak_min=21))
    assert not v.found and v.s == 20 and v.z0 is None
    assert find_vertex([trk(20, 0)], FULL.updated(peak_min=20)).found
    assert not find_vertex([trk(20, 0)], FULL.updated(pt_max=0, peak_min=0)).found


def test_sum_saturates():
    tracks = [trk(16383, 0)] * 141
    v = find_vertex(tracks, FULL.updated(pt_max=16383))
    assert v.s == 141 * 16383 and v.sum == 65535
    word = vertex_word(7, v.z0, v.sum)
    assert decode_vertex(word) == {"bx": 7, "z0": v.z0, "sum": 65535, "spare": 0}


# -----------------------------------------------------------------------------
# Block model
# -----------------------------------------------------------------------------
def frames(events, head=10, bx0=0, orbit_len=594, faults=None, start_pos=0):
    links = [{}, {}, {}]
    heads = []
    for n, event in enumerate(events):
        h = head + 48 * n
        pos = (start_pos + n) % orbit_len
        bx = (bx0 + 6 * pos) % 4096
        for link, beats in enumerate(gen.frame_beats(event, bx, int(pos == 0),
                                                     (faults or {}).get(n))):
            for c, beat in beats.items():
                links[link][h + c] = beat
        heads.append(h)
    return links, heads


def one_track(z0=0, pt=40):
    return [[gen.track(pt, 0, z0)], [], []]


def test_model_words_and_bx():
    links, heads = frames([one_track(4 * n) for n in range(6)], bx0=4090, orbit_len=4)
    run = PvModel().run(links, heads[-1] + 80, writes=[(2, REG_ORBIT_LEN, 4, 0xF),
                                                       (5, REG_CTRL, CTRL_COMMIT, 0xF)])
    assert run.write_errors == [False, False]
    # the block stays aligned, so the frame after the last one is an empty event
    # with a protocol error on every link
    assert [e.bx for e in run.events] == [4090, 0, 6, 12, 4090, 0, 6]
    assert [e.snapshot for e in run.events[:6]] == [True, False, False, False, False, False]
    for n, h in enumerate(heads):
        word = decode_vertex(run.words[h + 63])
        assert word["bx"] == run.events[n].bx
        assert word["z0"] == find_vertex([gen.track(40, 0, 4 * n)]).z0
    assert len(run.words) == 6
    counters = run.counters_at(heads[-1] + 65)
    assert counters[CNT_VTX_SENT] == 6 and counters[CNT_TRK_SEL] == 6
    assert counters[CNT_ALIGN] == 0 and counters[CNT_PROTO] == 1


def test_model_framing():
    events = [[[gen.track(40, 0, 0)], [gen.track(40, 0, 100), gen.track(40, 0, 100)], []]] * 3
    faults = {0: {1: "no_header"}, 1: {1: "bad_bx"}, 2: {0: "no_tlast"}}
    links, heads = frames(events, faults=faults)
    run = PvModel().run(links, heads[-1] + 80)
    first, second, third = run.events[:3]
    assert first.proto_err == [0, 1, 0] and not any(first.align_err)
    assert [t["link"] for t in first.tracks] == [0]
    assert second.align_err == [False, True, False] and len(second.tracks) == 3
    assert third.proto_err == [1, 0, 0]
    assert (heads[0] + 2, CNT_PROTO + 1, 1) in run.increments
    assert (heads[1] + 2, CNT_ALIGN + 1, 1) in run.increments
    assert (heads[2] + 49, CNT_PROTO + 0, 1) in run.increments
    counters = run.counters_at(heads[-1] + 48)
    assert counters[CNT_PROTO + 1] == 1 and counters[CNT_ALIGN + 1] == 1


def test_model_commit_and_refusals():
    links, heads = frames([one_track()] * 3, orbit_len=594)
    writes = [(3, REG_WINDOW, 0, 0xF), (6, REG_WINDOW, 5, 0xF), (9, REG_WINDOW, 1, 0xF),
              (12, REG_CTRL, CTRL_COMMIT, 0xF)]
    links, heads = frames([one_track()] * 3, head=20)
    writes += [(heads[0] + 1, REG_PT_MIN, 9, 0xF), (heads[0] + 2, REG_PT_MIN, 9, 0xF)]
    run = PvModel().run(links, heads[-1] + 80, writes=writes)
    assert run.write_errors == [True, True, False, False, True, False]
    assert run.events[0].cfg.window == 1 and run.events[0].epoch == 1
    assert run.read(REG_CTRL, heads[0] + 1) == (1, False)
    assert run.read(REG_CTRL, heads[0] + 2) == (0, False)
    assert run.read(REG_STATE, heads[0] + 1) == (3, False)
    assert run.read(REG_PT_MIN, heads[0] + 3) == (9, False)


def test_model_reset_word_cycle():
    links, heads = frames([one_track()] * 3)
    on_word = PvModel().run(links, heads[-1] + 80, aresets=[(heads[1] + 63, heads[1] + 64)])
    assert heads[1] + 63 in on_word.words and heads[2] + 63 not in on_word.words
    before = PvModel().run(links, heads[-1] + 80, aresets=[(heads[1] + 62, heads[1] + 62)])
    assert heads[1] + 63 not in before.words and heads[0] + 63 in before.words
    assert before.read(REG_STATE, heads[1] + 63) == (0, False)
    assert before.read(REG_EVENT, heads[1] + 62) == (2, False)


def test_model_resync_and_ref_port():
    links, heads = frames([one_track()] * 4)
    # s_trk0 silent from event 1 on, alignment on s_trk2 after a resync
    for c in list(links[0]):
        if c >= heads[1]:
            del links[0][c]
    writes = [(heads[0] + 10, REG_REF_PORT, 3, 0xF), (heads[0] + 13, REG_REF_PORT, 2, 0xF),
              (heads[0] + 20, REG_CTRL, CTRL_RESYNC, 0xF)]
    run = PvModel().run(links, heads[-1] + 80, writes=writes)
    assert run.write_errors == [True, False, False]
    assert [e.head for e in run.events] == [heads[0]]
    links2 = [links[0], links[1], dict(links[2])]
    for c, beat in list(links2[2].items()):
        if beat[2] and c == heads[2]:
            links2[2][c] = (beat[0] | 1 << 12, beat[1], 1)
    run = PvModel().run(links2, heads[-1] + 80, writes=writes)
    assert [e.head for e in run.events][:3] == [heads[0], heads[2], heads[3]]
    assert run.events[1].proto_err[0] == 1


def test_model_counter_clear_meets_increment():
    links, heads = frames([one_track()])
    when = heads[0] + 3 + 1
    run = PvModel().run(links, heads[0] + 80, writes=[(when, REG_COUNT + 4 * CNT_TRK_SEL, 1, 1),
                                                      (when + 3, REG_CTRL, CTRL_CLEAR, 1),
                                                      (when + 6, REG_ERR, 0x1FF, 3)])
    assert run.read(REG_COUNT + 4 * CNT_TRK_SEL, when + 1) == (1, False)
    assert run.read(REG_COUNT + 4 * CNT_TRK_SEL, when + 4) == (0, False)
    assert run.counters[CNT_VTX_SENT] == 1 and run.counters[CNT_NO_VTX] == 0
    assert run.read(REG_ERR, heads[0] + 48) == (0, False)
    assert run.read(REG_ERR, heads[0] + 80) == (0x38 | 1 << CNT_VTX_SENT, False)


# -----------------------------------------------------------------------------
# Generator
# -----------------------------------------------------------------------------
def test_generator():
    source = gen.EventGen(7)
    events = source.events(100)
    close = sum(1 for e in events if find_vertex(e.tracks).found
                and abs(find_vertex(e.tracks).z0 - e.pv_z0) <= 20)
    assert close >= 85
    assert all(len(link) <= 47 for e in events for link in e.links)
    full = gen.EventGen(8, full=True).event()
    assert [len(link) for link in full.links] == [47, 47, 47]
    for event in events[:10]:
        for t in event.tracks:
            if t["vertex"] == 0:
                assert round(t["true_z0"]) == event.pv_z0
            assert abs(t["z0"] - t["true_z0"]) < 20
