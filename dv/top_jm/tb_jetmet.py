# =============================================================================
# tb_jetmet.py : tq_jetmet top-level testbench
# =============================================================================
import pathlib
import sys

import cocotb
import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

from jmenv import (FRAME, LATENCY, JetMetEnv, Stimulus, case_run, case_stimulus,  # noqa: E402
                   cases, check_invariants, gen, words)
from jmmodel import met_double, metrics  # noqa: E402
from jmmodel.config import CTRL_COMMIT, CTRL_RESYNC, NCAND_FRAME  # noqa: E402

MAG_MIN = 40


async def run(dut, stim):
    env = JetMetEnv(dut, stim)
    await env.run()
    return env


def header(out):
    return words.decode_out_header(out[0])


def usable(nrank):
    """Fixed indices of the ranks the build reads."""
    return [18 * r + k for r in range(6) for k in range(nrank)]


def separated_seeds(rng, count, nrank, pt_min=100, pt_max=4000):
    """count seeds of distinct pT on readable ranks, clear of each other's cones."""
    pts = sorted((int(p) for p in rng.choice(np.arange(pt_min, pt_max), count, replace=False)),
                 reverse=True)
    places = rng.permutation(usable(nrank))[:count]
    cands = [0] * NCAND_FRAME
    seeds = []
    for j, (pt, index) in enumerate(zip(pts, places)):
        eta, phi = gen.seed_position(j)
        cands[int(index)] = words.cand_word(pt, eta, phi)
        seeds.append((pt, eta, phi, 1))
    return cands, seeds


# =============================================================================
# Physics and occupancy
# =============================================================================
@cocotb.test()
async def test_physics(dut):
    """tq_pfc's generator and model feed the block, every frame as tq_pfc sends it."""
    slots, _ = gen.pfc_slots(16, seed=31, n_pu=40, n_jets=3)
    stim = Stimulus()
    heads = [stim.slot(s) for s in slots]
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)
    outputs = [stim.outputs[h] for h in heads]
    env.expect(all(out is not None for out in outputs), "a physics slot left the model unaligned")
    jets = sum(1 for out in outputs if out for w in out[1:13] if w)
    env.expect(jets >= len(heads), f"{jets} jets in {len(heads)} physics events")
    env.expect(check_invariants(env, heads) == len(heads), "a physics frame was not seen whole")
    env.conclude()


@cocotb.test()
async def test_empty(dut):
    stim = Stimulus()
    heads = stim.frames([gen.CandGen(0).empty() for _ in range(6)], bx0=4000)
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)
    for n, h in enumerate(heads):
        out = env.words_of(h)
        if out is None:
            env.fail(f"empty event {n} gave no frame")
            continue
        flags = header(out)
        env.expect(out[1:] == [0] * 14, f"empty event {n}: words {out[1:]}")
        env.expect((flags["event"], flags["bx"], flags["orbit"]) ==
                   (n, (4000 + 6 * n) % 4096, int(n == 0)),
                   f"empty event {n}: header {flags}")
    env.conclude()


@cocotb.test()
async def test_full(dut):
    """Every one of the 108 slots holds a contributing candidate."""
    source = gen.CandGen(41)
    lists = [source.full() for _ in range(8)]
    stim = Stimulus()
    heads = stim.frames(lists)
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)
    readable = 6 * stim.nrank
    for n, cands in enumerate(lists):
        env.expect(sum(1 for w in cands if w) == NCAND_FRAME, f"full event {n} is not full")
        out = env.words_of(heads[n])
        if out is None:
            env.fail(f"full event {n} gave no frame")
            continue
        total = sum(words.decode_cand(w)["pt"] for i, w in enumerate(cands) if i % 18 < stim.nrank)
        env.expect(cases.missing(out)["sumet"] == min(total, 65535),
                   f"full event {n}: sumET {cases.missing(out)['sumet']}, {readable} candidates "
                   f"sum to {total}")
    env.expect(check_invariants(env, heads) == len(heads), "a full frame was not seen whole")
    env.conclude()


@cocotb.test()
async def test_seeds(dut):
    """More seeds than jets: the hardest seeds make the jets and JET_TRUNC is set.

    The count of jets and a seed on an ignored rank show the capacities the
    block was built with.
    """
    rng = np.random.default_rng(51)
    stim = Stimulus()
    dut._log.info("model capacities: %d ranks per region, %d jets", stim.nrank, stim.njet)
    expected = []
    lists = []
    for count in (13, 15, 20, 30):
        cands, seeds = separated_seeds(rng, count, stim.nrank)

        # the hardest candidate on the first rank the build ignores, if any
        if stim.nrank < 18:
            cands[stim.nrank] = words.cand_word(5000, *gen.seed_position(41))
        lists.append(cands)
        expected.append(seeds[:min(stim.njet, 12)])
    heads = stim.frames(lists)
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)
    for n, h in enumerate(heads):
        out = env.words_of(h)
        if out is None:
            env.fail(f"seed event {n} gave no frame")
            continue
        wanted = expected[n] + [None] * (12 - len(expected[n]))
        env.expect(cases.jets(out) == wanted, f"seed event {n}: jets {cases.jets(out)}, "
                                              f"expected {wanted}")
        env.expect(header(out)["jet_trunc"] == 1, f"seed event {n}: JET_TRUNC clear")
    count = env.read_value("end.COUNT6")
    env.expect(count == (len(heads), False), f"JET_TRUNC counter {count}, {len(heads)} events")
    env.conclude()


@cocotb.test()
async def test_back_to_back(dut):
    """20 full events back to back, each with 13 seeds: 20 frames, one every 48 cycles."""
    rng = np.random.default_rng(61)
    source = gen.CandGen(62)
    stim = Stimulus()
    lists = []
    for _ in range(20):
        cands = source.full()
        seeds, _ = separated_seeds(rng, 13, stim.nrank, pt_min=1000)
        lists.append([s or c for s, c in zip(seeds, cands)])
    heads = stim.frames(lists)
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)
    first = heads[0] + LATENCY
    seen = [c for c in env.headers if first <= c <= heads[-1] + LATENCY]
    env.expect(seen == [first + FRAME * n for n in range(20)],
               f"output headers of the 20 events on cycles {seen}")
    for n, h in enumerate(heads):
        out = env.words_of(h)
        if out is None:
            env.fail(f"back-to-back event {n} gave no whole frame")
            continue
        jets = [j for j in cases.jets(out) if j is not None]
        env.expect(len(jets) == min(stim.njet, 12) and header(out)["jet_trunc"] == 1,
                   f"back-to-back event {n}: {len(jets)} jets, JET_TRUNC "
                   f"{header(out)['jet_trunc']}")
    check_invariants(env, heads)
    env.conclude()


# =============================================================================
# Frame edges
# =============================================================================
@cocotb.test()
async def test_frame_edges(dut):
    """ETA_MAX edge, phi beyond 720, sideband with tvalid low, one error per beat."""
    first = cases.cands({0: (300, 550, -440), 3: (50, 540, 1000), 6: (400, -551, 0),
                         9: (80, 551, -440), 4: (90, 0, 0), 8: (70, -300, 0)})
    slot = words.frame_from_candidates(0, 1, first)
    slot = words.header_tlast(slot, 0)
    slot = words.set_beat(slot, 2, 7, words.Beat(0, 0x1234, 1, 1))
    slot = words.set_beat(slot, 1, 2, slot.streams[1][2]._replace(tvalid=0, tuser=1))
    slot = words.set_beat(slot, 2, 3, slot.streams[2][3]._replace(tuser=1, tlast=1))
    stim = Stimulus()
    heads = [stim.slot(slot)]
    heads += stim.counted([cases.cands({50: (200, 0, 1000)}), cases.cands({50: (200, 0, -440)})])
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)

    out = [env.words_of(h) for h in heads]
    if None in out:
        env.fail("an edge event gave no whole frame")
        env.conclude()
    env.expect(cases.jets(out[0])[:2] == [(350, 550, -440, 2), None],
               f"ETA_MAX and phi alias event: jets {cases.jets(out[0])[:2]}")
    env.expect(cases.missing(out[0])["sumet"] == 350,
               f"ETA_MAX event: sumET {cases.missing(out[0])['sumet']}")
    flags = header(out[0])
    env.expect((flags["proto_err"], flags["align_err"], flags["orbit"]) == (1, 0, 1),
               f"sideband event header {flags}")
    alias, plain = cases.missing(out[1]), cases.missing(out[2])
    keys = ("px", "py", "met", "met_phi", "sumet")
    env.expect([alias[k] for k in keys] == [plain[k] for k in keys],
               f"phi 1000 gives {alias}, phi -440 gives {plain}")
    env.expect(abs(plain["met"] - 200) <= 1 and abs(plain["met_phi"] - 280) <= 1,
               f"one candidate at phi -440: MET {plain['met']} at {plain['met_phi']}")
    counts = [env.read_value(f"end.COUNT{i}") for i in range(9)]
    env.expect(counts == [(n, False) for n in (0, 0, 0, 1, 1, 1, 0, 0, 0)],
               f"counters {counts}")
    env.conclude()


@cocotb.test()
async def test_realign_off_grid(dut):
    """After a resync the source restarts 17 cycles off its old frame grid."""
    source = gen.CandGen(121)
    stim = Stimulus()
    heads = stim.frames([source.random(50) for _ in range(4)], bx0=33)
    stim.write("CTRL", CTRL_RESYNC)
    realign = stim.slot(words.frame_from_candidates(7, 1, source.random(50)),
                        head=heads[-1] + FRAME + 17)
    more = stim.counted([source.random(50) for _ in range(4)])
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)
    for n, head in enumerate([realign] + more):
        out = env.words_of(head)
        env.expect(out is not None and (header(out)["event"], header(out)["bx"]) ==
                   (n, 7 + 6 * n), f"event {n} after realignment: "
                   f"{None if out is None else header(out)}")
    env.conclude()


# =============================================================================
# Directed cases of the model package
# =============================================================================
@cocotb.test()
@cocotb.parametrize(name=[cocotb.Param(make.__name__, make.__name__) for make in cases.ALL])
async def test_case(dut, name):
    case = getattr(cases, name)()
    stim = Stimulus(case.nrank, case.njet)
    heads, writes = case_stimulus(case, stim)
    env = JetMetEnv(dut, stim)
    dut._log.info("case %s: %s", case.name, case.description)

    # the case's own check under this bench's access timing, on the model
    try:
        case.check(case_run(case, heads, writes, stim))
    except AssertionError as error:
        env.fail(f"model under the bench's timing fails the case check: {error}")
    await env.run()
    try:
        case.check(case_run(case, heads, writes, stim, env))
    except (AssertionError, TypeError) as error:
        env.fail(f"case {name}: {error}")
    env.conclude()


# =============================================================================
# Missing-energy accuracy
# =============================================================================
@cocotb.test()
async def test_met_accuracy(dut):
    """MET and MET_PHI of pile-up-like events against double precision."""
    lists = []
    for n in range(48):
        lists.append(gen.CandGen(700 + n).pileup(n_soft=60, n_hard=1, full_phi=n % 2 == 1))
    stim = Stimulus()
    heads = stim.frames(lists)
    stim.flush()
    env = await run(dut, stim)
    eta_max = stim.model.banks[0].eta_max
    rows = []
    for n, h in enumerate(heads):
        out = env.words_of(h)
        if out is None:
            env.fail(f"pile-up event {n} gave no frame")
            continue
        mag, angle = met_double(lists[n], eta_max, stim.nrank)
        if mag < MAG_MIN:
            continue
        met = cases.missing(out)
        mag_err = abs(met["met"] - mag)
        allowed = 0.01 * mag + 1.0
        angle_err = abs(metrics.angle_error(met["met_phi"], angle))
        rows.append((n, mag, mag_err, mag_err / allowed, angle_err,
                     mag_err <= allowed and angle_err <= 2.0))
    if len(rows) < 20:
        env.fail(f"only {len(rows)} events of at least {MAG_MIN} LSB")
    else:
        within = sum(r[5] for r in rows) / len(rows)
        dut._log.info("missing energy over %d events of at least %d LSB: %.2f %% within, worst "
                      "magnitude error %.3f LSB (%.3f of 1 %% + 1 LSB), worst angle error %.3f "
                      "LSB", len(rows), MAG_MIN, 100 * within, max(r[2] for r in rows),
                      max(r[3] for r in rows), max(r[4] for r in rows))
        for n, mag, mag_err, ratio, angle_err, ok in rows:
            env.expect(ok, f"pile-up event {n}: magnitude {mag:.2f} LSB, error {mag_err:.3f} "
                           f"LSB, angle error {angle_err:.3f} LSB")
    env.conclude()


# =============================================================================
# Resets and resync
# =============================================================================
@cocotb.test()
async def test_aresetn_mid_event(dut):
    """aresetn alone in an input and an output frame, then a header and an access at once."""
    source = gen.CandGen(81)
    stim = Stimulus()
    heads = stim.frames([source.random(40) for _ in range(4)], bx0=100)
    h = heads[-1]

    # low on beats 10 to 47 of event 3, beats 6 to 43 of event 0's output
    stim.areset(h + 10, 38)
    realign = stim.slot(words.frame_from_candidates(300, 1, source.random(40)))
    stim.read("EVENT", setup=realign, key="after.EVENT")
    stim.write("SEED_THR", 30, key="after.SEED_THR")
    stim.read("STATE", key="after.STATE")
    more = stim.counted([source.random(40) for _ in range(3)])
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)

    env.expect(heads[0] + LATENCY in env.headers, "event 0's header did not leave before aresetn")
    env.expect(env.words_of(heads[0]) is None, "event 0's frame was not cut by aresetn")
    for n in (1, 2, 3):
        env.expect(heads[n] + LATENCY not in env.headers, f"event {n} left a frame after aresetn")
    for n, head in enumerate([realign] + more):
        out = env.words_of(head)
        env.expect(out is not None and (header(out)["event"], header(out)["bx"]) ==
                   (n, 300 + 6 * n), f"realigned event {n}: "
                   f"{None if out is None else header(out)}")
    env.expect(env.read_value("after.EVENT") == (0, False),
               f"EVENT read on the first cycle after aresetn: {env.read_value('after.EVENT')}")
    env.conclude()


@cocotb.test()
async def test_presetn_mid_event(dut):
    """presetn alone under traffic: an access held by it, then a header and an access at once."""
    source = gen.CandGen(91)
    stim = Stimulus()
    lists = [source.random(40) for _ in range(6)]
    slots = gen.frame_sequence(lists, bx0=8)
    slots[1] = words.clear_tvalid(slots[1], 0, 10)
    slots[2] = words.clear_tvalid(slots[2], 1, 25)
    slots[2] = words.clear_tvalid(slots[2], 2, 9)
    heads = [stim.slot(s) for s in slots[:2]]
    stim.write("SEED_THR", 44)
    stim.write("CTRL", CTRL_COMMIT)

    # a read of ID held in its access phase by presetn on cycles 20 to 22
    h = stim.slot(slots[2])
    heads.append(h)
    stim.preset(h + 20, 3)
    stim.read("ID", setup=h + 19, key="held.ID")

    # presetn on cycles 20 to 47; the protocol error of beat 25 is lost with it
    h = stim.slot(slots[3])
    heads.append(h)
    stim.preset(h + 20, 28)
    heads.append(stim.slot(slots[4]))
    stim.read("SEED_THR", setup=heads[-1], key="after.SEED_THR")
    stim.read("CTRL", key="after.CTRL")
    stim.write("JET_THR", 90, key="after.JET_THR")
    heads.append(stim.slot(slots[5]))
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)

    env.expect(env.read_value("held.ID") == (0x54514A4D, False),
               f"ID read held by presetn: {env.read_value('held.ID')}")
    env.expect(env.read_value("after.SEED_THR") == (20, False),
               f"SEED_THR after presetn: {env.read_value('after.SEED_THR')}")
    env.expect(env.read_value("after.CTRL") == (0, False),
               f"CTRL after presetn: {env.read_value('after.CTRL')}")
    for n, head in enumerate(heads):
        out = env.words_of(head)
        env.expect(out is not None and header(out)["event"] == n,
                   f"event {n} under presetn: {None if out is None else header(out)}")
    env.conclude()


@cocotb.test()
async def test_both_mid_event(dut):
    """Both resets together: banks to defaults with epoch 0, then realignment."""
    source = gen.CandGen(101)
    stim = Stimulus()
    stim.write("ORBIT_LEN", 4)
    stim.write("SEED_THR", 200)
    stim.write("CTRL", CTRL_COMMIT)
    heads = stim.frames([source.random(50) for _ in range(5)], orbit_len=4)
    h = heads[-1]
    stim.both(h + 20, 28)
    realign = stim.slot(words.frame_from_candidates(40, 1, source.random(50)))
    stim.read("STATE", setup=realign, key="after.STATE")
    stim.read("ORBIT_LEN", key="after.ORBIT_LEN")
    more = stim.counted([source.random(50) for _ in range(5)])
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)

    for n, head in enumerate(heads[:2]):
        out = env.words_of(head)
        env.expect(out is not None and header(out)["epoch"] == 1,
                   f"event {n} before the resets: {None if out is None else header(out)}")
    for n, head in enumerate([realign] + more):
        out = env.words_of(head)
        env.expect(out is not None and header(out)["epoch"] == 0 and header(out)["event"] == n,
                   f"event {n} after both resets: {None if out is None else header(out)}")
    env.expect(env.read_value("after.ORBIT_LEN") == (594, False),
               f"ORBIT_LEN after both resets: {env.read_value('after.ORBIT_LEN')}")
    env.conclude()


@cocotb.test()
async def test_resync(dut):
    """CTRL.RESYNC mid-event, headers without ORBIT ignored, then realignment."""
    source = gen.CandGen(111)
    stim = Stimulus()
    heads = stim.frames([source.random(40) for _ in range(5)], bx0=12)
    stim.write("CTRL", CTRL_RESYNC, done=heads[-1] + 30)
    stim.read("STATE", key="resync.STATE")
    ignored = [stim.slot(words.frame_from_candidates(12 + 6 * n, 0, source.random(40)))
               for n in (5, 6)]
    stim.read("STATE", key="ignored.STATE")
    realign = stim.slot(words.frame_from_candidates(500, 1, source.random(40)))
    more = stim.counted([source.random(40) for _ in range(3)])
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)

    # the datapath clears on the cycle after the write, heads[-1] + 31
    clear = heads[-1] + 31
    for n, head in enumerate(heads):
        whole = head + LATENCY + 14 <= clear
        env.expect((env.words_of(head) is not None) == whole,
                   f"event {n} before the resync: frame {'missing' if whole else 'not cut'}")
    for head in ignored:
        env.expect(head + LATENCY not in env.headers, "a header without ORBIT aligned the block")
    for n, head in enumerate([realign] + more):
        out = env.words_of(head)
        env.expect(out is not None and (header(out)["event"], header(out)["bx"]) ==
                   (n, 500 + 6 * n), f"realigned event {n}: "
                   f"{None if out is None else header(out)}")
    env.expect(env.read_value("ignored.STATE")[0] & 2 == 0, "STATE.ALIGNED set after a resync")
    env.conclude()


# =============================================================================
# Runner
# =============================================================================
def sources():
    import tqrun
    files = tqrun.read_filelist(tqrun.RTL / "tq_jetmet.f")
    sva = ROOT / "dv" / "sva"
    files += sorted(str(p) for p in sva.glob("tq_jm_*_chk.sv"))
    files += [str(sva / "tq_jetmet_chk.sv"), str(sva / "tq_jetmet_cover.sv")]
    return files


if __name__ == "__main__":
    import cocotb_tools.runner
    import tqrun

    # The machine is shared, so the C++ build is held to two jobs.
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    modules = [name for name in ("tb_jetmet", "tb_jm_config") if (HERE / f"{name}.py").exists()]
    if len(sys.argv) > 1:
        modules = sys.argv[1:]
    tqrun.run_bench("tb_jetmet", "tq_jetmet", sources(), modules, HERE)
