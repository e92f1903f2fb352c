# =============================================================================
# tb_jm_config.py : tq_jetmet registers, configuration epochs and status
# =============================================================================
import pathlib
import sys

import cocotb
import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from jmenv import (LATENCY, NCOUNT, JetMetEnv, Stimulus, cases, check_invariants,  # noqa: E402
                   gen, words)
from jmmodel.config import CTRL_CLEAR, CTRL_COMMIT, CTRL_RESYNC  # noqa: E402

RESET_VALUES = {
    "ID": 0x54514A4D, "LATENCY": 0x96, "CTRL": 0, "STATE": 0, "EVENT": 0, "ORBIT": 0, "ERR": 0,
    "VERSION": 0x100, "SEED_THR": 0x14, "CONE_R": 0x5C, "JET_THR": 0x3C, "ETA_MAX": 0x226,
    "ORBIT_LEN": 0x252,
}
UNMAPPED = (0x00C, 0x024, 0x0FC, 0x114, 0x1FC, 0x224, 0x300, 0xFFC)


async def run(dut, stim):
    env = JetMetEnv(dut, stim)
    await env.run()
    return env


def header(out):
    return words.decode_out_header(out[0])


def expect_reads(env, wanted):
    for key, value in wanted.items():
        seen = env.read_value(key)
        env.expect(seen == value, f"{key}: read {seen}, expected {value}")


def expect_errors(env, accesses, wanted):
    for access, error in zip(accesses, wanted):
        seen = None if access.seen is None else bool(access.seen["pslverr"])
        env.expect(seen == error, f"{access.describe()}: pslverr {seen}, expected {error}")


def aligning(stim, cands, bx=0):
    return stim.slot(words.frame_from_candidates(bx, 1, cands))


# =============================================================================
# Register map and bus
# =============================================================================
@cocotb.test()
async def test_register_map(dut):
    """Reset values, unmapped offsets, ignored address bits and pprot, byte strobes."""
    rng = np.random.default_rng(5)
    stim = Stimulus()
    wanted = {}
    for name, value in RESET_VALUES.items():
        stim.read(name, key=f"reset.{name}", prot=int(rng.integers(8)))
        wanted[f"reset.{name}"] = (value, False)
    for index in range(NCOUNT):
        stim.read(f"COUNT{index}", key=f"reset.COUNT{index}", prot=int(rng.integers(8)))
        wanted[f"reset.COUNT{index}"] = (0, False)
    for offset in UNMAPPED:
        stim.read(offset, key=f"unmapped.{offset}")
        wanted[f"unmapped.{offset}"] = (0, True)
    for offset, value in ((0x001, 0x54514A4D), (0x106, 0x5C), (0x20B, 0)):
        stim.read(offset, key=f"low.{offset}")
        wanted[f"low.{offset}"] = (value, False)

    # byte strobes
    writes = [
        stim.write("SEED_THR", 0xFFFFFFFF, strb=0x1),
        stim.write("SEED_THR", 0x00001200, strb=0x2),
        stim.write("SEED_THR", 0xFFFF0000, strb=0xC),
        stim.write("JET_THR", 0x0000FFFF, strb=0x0),
        stim.write("ETA_MAX", 0x0000FFFF, strb=0x3, prot=5),
        stim.write("COUNT0", 0x2),
        stim.write("ERR", 0x0),
        stim.write("CTRL", 0x0101, strb=0x2),
        stim.write("CTRL", CTRL_RESYNC | CTRL_CLEAR),
    ]
    for offset in UNMAPPED[:3]:
        writes.append(stim.write(offset, 0xFFFFFFFF))
    for name, value in (("SEED_THR", 0x12FF), ("JET_THR", 0x3C), ("ETA_MAX", 0xFFF),
                        ("CTRL", 0), ("STATE", 0)):
        stim.read(name, key=f"after.{name}")
        wanted[f"after.{name}"] = (value, False)
    env = await run(dut, stim)
    expect_reads(env, wanted)
    expect_errors(env, writes, [False] * 9 + [True] * 3)
    env.conclude()


@cocotb.test()
async def test_refused_writes(dut):
    """CONE_R above 127, ORBIT_LEN below 4, RO registers, staging writes under COMMIT."""
    stim = Stimulus()
    plan = [
        ("CONE_R", 128, 0xF, True),
        ("CONE_R", 127, 0xF, False),
        ("CONE_R", 0xFF80, 0x2, False),
        ("CONE_R", 0x80, 0x1, True),
        ("ORBIT_LEN", 3, 0xF, True),
        ("ORBIT_LEN", 4, 0xF, False),
        ("ORBIT_LEN", 0x103, 0xF, False),
        ("ORBIT_LEN", 0x0000, 0x2, True),
        ("ORBIT_LEN", 0x0400, 0x2, True),
        ("ORBIT_LEN", 0x0000, 0x1, False),
        ("ID", 0, 0xF, True),
        ("LATENCY", 0, 0xF, True),
        ("STATE", 3, 0xF, True),
        ("EVENT", 1, 0xF, True),
        ("ORBIT", 1, 0xF, True),
        ("VERSION", 0, 0xF, True),
        (0x024, 1, 0xF, True),
        ("CTRL", CTRL_COMMIT, 0xF, False),
        ("SEED_THR", 77, 0xF, True),
        ("ETA_MAX", 100, 0x1, True),
        ("CONE_R", 10, 0xF, True),
        ("CTRL", 0, 0xF, False),
        ("SEED_THR", 77, 0xF, False),
    ]
    writes = [stim.write(reg, data, strb) for reg, data, strb, _ in plan]
    wanted = {}
    for name, value in (("CONE_R", 127), ("ORBIT_LEN", 0x100), ("SEED_THR", 77),
                        ("ETA_MAX", 0x226), ("ID", 0x54514A4D), ("LATENCY", LATENCY),
                        ("STATE", 0), ("EVENT", 0), ("CTRL", 0)):
        stim.read(name, key=f"after.{name}")
        wanted[f"after.{name}"] = (value, False)
    env = await run(dut, stim)
    expect_errors(env, writes, [error for _, _, _, error in plan])
    expect_reads(env, wanted)
    env.conclude()


# =============================================================================
# Configuration epochs
# =============================================================================
@cocotb.test()
async def test_config_in_flight(dut):
    """A commit mid-orbit with events in flight takes effect at the next orbit start."""
    source = gen.CandGen(17)
    lists = [source.random(60, pt_mean=30.0) for _ in range(16)]
    stim = Stimulus()
    stim.write("ORBIT_LEN", 4)
    stim.write("CTRL", CTRL_COMMIT)
    heads = [aligning(stim, lists[0], bx=900)]
    heads += stim.counted(lists[1:6])

    # new configuration written during event 5, two events after an orbit start
    new = {"SEED_THR": 200, "CONE_R": 40, "JET_THR": 250, "ETA_MAX": 300, "ORBIT_LEN": 5}
    for name, value in new.items():
        stim.write(name, value)
    stim.write("CTRL", CTRL_COMMIT)
    heads += stim.counted(lists[6:11])

    # staging written without a commit changes no event
    stim.write("CTRL", 0)
    stim.write("SEED_THR", 20)
    heads += stim.counted(lists[11:])
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)

    starts = {0, 4, 8, 13}
    for n, head in enumerate(heads):
        out = env.words_of(head)
        if out is None:
            env.fail(f"event {n} gave no frame")
            continue
        flags = header(out)
        epoch = 1 if n < 8 else 0
        env.expect((flags["epoch"], flags["orbit"]) == (epoch, int(n in starts)),
                   f"event {n}: EPOCH {flags['epoch']} ORBIT {flags['orbit']}, expected "
                   f"{epoch} and {int(n in starts)}")
        if n >= 8:
            low = [j for j in cases.jets(out) if j is not None and j[0] < 250]
            env.expect(not low, f"event {n}: jets below the new JET_THR {low}")
    jets = sum(1 for h in heads[8:] for j in cases.jets(env.words_of(h) or [0] * 15)[:1] if j)
    env.expect(jets > 0, "no event under the new configuration made a jet")
    check_invariants(env, heads)
    env.conclude()


@cocotb.test()
async def test_snapshot_same_cycle(dut):
    """Writes completing on the snapshot cycle, and a staging write on the cycle after."""
    source = gen.CandGen(23)
    lists = [source.random(40, pt_mean=20.0) for _ in range(20)]
    stim = Stimulus()
    stim.write("ORBIT_LEN", 4)
    stim.write("CTRL", CTRL_COMMIT)
    heads = [aligning(stim, lists[0])]
    heads += stim.counted(lists[1:4])
    stim.write("SEED_THR", 300)

    # COMMIT set on the snapshot cycle of event 4 waits for event 8
    heads += stim.counted(lists[4:5])
    late_commit = stim.write("CTRL", CTRL_COMMIT, done=heads[4] + 1)
    stim.read("CTRL", key="e4.CTRL")
    heads += stim.counted(lists[5:9])

    # staging write on the snapshot cycle of event 8 is refused
    refused = stim.write("ETA_MAX", 400, done=heads[8] + 1)
    stim.read("CTRL", key="e8.CTRL")
    heads += stim.counted(lists[9:10])
    stim.write("CONE_R", 50)
    stim.write("CTRL", CTRL_COMMIT)
    heads += stim.counted(lists[10:13])

    # staging write on the cycle after the snapshot of event 12 is accepted
    accepted = stim.write("SEED_THR", 20, done=heads[12] + 2)
    heads += stim.counted(lists[13:14])
    stim.write("CTRL", CTRL_COMMIT)
    heads += stim.counted(lists[14:17])

    # a COMMIT clear on the snapshot cycle of event 16 does not cancel it
    cancel = stim.write("CTRL", 0, done=heads[16] + 1)
    stim.read("CTRL", key="e16.CTRL")
    stim.read("STATE", key="e16.STATE")
    heads += stim.counted(lists[17:])
    stim.flush()
    env = await run(dut, stim)

    expect_errors(env, [late_commit, refused, accepted, cancel], [False, True, False, False])
    expect_reads(env, {"e4.CTRL": (1, False), "e8.CTRL": (0, False), "e16.CTRL": (0, False),
                       "e16.STATE": (2, False)})
    for n, head in enumerate(heads):
        out = env.words_of(head)
        epoch = (1, 1, 0, 1, 0)[n // 4]
        env.expect(out is not None and header(out)["epoch"] == epoch,
                   f"event {n}: {None if out is None else header(out)}, expected EPOCH {epoch}")
    env.conclude()


# =============================================================================
# Status counters
# =============================================================================
@cocotb.test()
async def test_counter_rules(dut):
    """Read, clear and increment of one counter or ERR bit on one cycle."""
    source = gen.CandGen(29)
    lists = [source.random(30) for _ in range(7)]
    slots = gen.frame_sequence(lists, bx0=64)
    for s in range(3):
        slots[1] = words.corrupt_header(slots[1], s, "bx")
    for s in (1, 2):
        slots[2] = words.corrupt_header(slots[2], s, "bx")
    slots[3] = words.corrupt_header(slots[3], 2, "bx")
    slots[4] = words.corrupt_header(slots[4], 0, "bx")
    slots[4] = words.clear_tvalid(slots[4], 0, 20)
    slots[5] = words.clear_tvalid(slots[5], 1, 30)

    stim = Stimulus()
    heads = [stim.slot(s) for s in slots[:2]]

    # event 1: ALIGN_PF0..2 count on cycle 2; a read starting then sees the old value
    h = heads[1]
    stim.read("COUNT0", first=h + 2, key="e1.COUNT0.before")
    stim.read("COUNT0", first=h + 5, key="e1.COUNT0.after")
    stim.read("ERR", first=h + 8, key="e1.ERR")

    # event 2: COUNT1 cleared on the cycle of its increment keeps the increment
    h = stim.slot(slots[2])
    stim.write("COUNT1", 1, done=h + 2)
    stim.read("COUNT1", key="e2.COUNT1")
    stim.read("COUNT2", key="e2.COUNT2")

    # event 3: ERR bit 2 cleared on the cycle it is set stays set, bit 1 clears
    h = stim.slot(slots[3])
    stim.write("ERR", 0x6, done=h + 2)
    stim.read("ERR", key="e3.ERR")

    # event 4: CTRL.CLEAR on the cycle of a protocol-error increment keeps it
    h = stim.slot(slots[4])
    stim.write("CTRL", CTRL_CLEAR, done=h + 22)
    stim.read("ERR", key="e4.ERR")

    # event 5: a protocol-error increment on cycle 32, read on and after it
    h = stim.slot(slots[5])
    stim.read("COUNT4", first=h + 32, key="e5.COUNT4.before")
    stim.read("COUNT4", first=h + 35, key="e5.COUNT4.after")
    stim.slot(slots[6])
    stim.flush()
    stim.status_reads()
    env = await run(dut, stim)

    expect_reads(env, {
        "e1.COUNT0.before": (0, False), "e1.COUNT0.after": (1, False), "e1.ERR": (0x7, False),
        "e2.COUNT1": (1, False), "e2.COUNT2": (2, False), "e3.ERR": (0x5, False),
        "e4.ERR": (0x8, False), "e5.COUNT4.before": (0, False), "e5.COUNT4.after": (1, False),
        "end.COUNT0": (0, False), "end.COUNT1": (0, False), "end.COUNT2": (0, False),
        "end.COUNT3": (1, False), "end.COUNT4": (1, False), "end.ERR": (0x18, False),
    })
    env.conclude()


# =============================================================================
# Random traffic
# =============================================================================
STAGING = ("SEED_THR", "CONE_R", "JET_THR", "ETA_MAX", "ORBIT_LEN")
READABLE = list(RESET_VALUES) + [f"COUNT{i}" for i in range(NCOUNT)] + [0x024]


def random_write(rng):
    """A register write as software might issue it, refused ones included."""
    pick = rng.random()
    strb = 0xF if rng.random() < 0.8 else int(rng.integers(16))
    if pick < 0.45:
        name = STAGING[int(rng.integers(len(STAGING)))]
        value = {"SEED_THR": int(rng.integers(0, 400)), "CONE_R": int(rng.integers(20, 140)),
                 "JET_THR": int(rng.integers(0, 600)), "ETA_MAX": int(rng.integers(200, 700)),
                 "ORBIT_LEN": int(rng.integers(2, 9))}[name]
        return name, value, strb
    if pick < 0.7:
        return "CTRL", int(rng.choice([CTRL_COMMIT, CTRL_COMMIT, 0, CTRL_CLEAR, CTRL_RESYNC])), strb
    if pick < 0.8:
        return "ERR", int(rng.integers(0, 1 << NCOUNT)), strb
    if pick < 0.9:
        return f"COUNT{int(rng.integers(NCOUNT))}", 1, strb
    return ("ID", "EVENT", 0x024)[int(rng.integers(3))], int(rng.integers(1 << 32)), strb


def random_fault(rng, slot):
    """One input fault that leaves no ORBIT header off beat 0."""
    s = int(rng.integers(3))
    pick = int(rng.integers(6))
    if pick == 0:
        return words.drop_header(slot, s)
    if pick == 1:
        return words.corrupt_header(slot, s, ("bx", "orbit", "vtx_miss")[int(rng.integers(3))])
    if pick == 2:
        return words.clear_tvalid(slot, s, int(rng.choice(sorted(words.CANDIDATE_BEATS))))
    if pick == 3:
        return words.move_tlast(slot, s, int(rng.choice(sorted(words.CANDIDATE_BEATS))))
    if pick == 4:
        return words.valid_on_idle(slot, s, int(rng.choice(sorted(words.IDLE_BEATS))), 5)
    return words.header_tlast(slot, s)


def random_stimulus(seed, slots=60):
    rng = np.random.default_rng(seed)
    source = gen.CandGen(seed + 100)
    stim = Stimulus()
    stim.resets = 0
    for _ in range(slots):
        cands = source.random(int(rng.integers(0, 109)), pt_mean=float(rng.uniform(2, 40)))
        fields = stim.model.next_header()
        if fields is None:
            orbit = 1 if rng.random() < 0.7 else 0
            slot = words.frame_from_candidates(int(rng.integers(4096)), orbit, cands)
        else:
            slot = words.frame_from_candidates(fields[0], fields[1], cands,
                                               int(rng.integers(8)) << 13)
            if rng.random() < 0.2:
                slot = random_fault(rng, slot)
        h = stim.slot(slot)

        # register traffic inside this slot's window, then perhaps a reset
        cycle = h + int(rng.integers(1, 12))
        for _ in range(int(rng.integers(0, 5))):
            setup = max(cycle, stim.bus_free)
            if setup + 2 > h + 40:
                break
            if rng.random() < 0.5:
                name = READABLE[int(rng.integers(len(READABLE)))]
                stim.read(name, setup=setup, prot=int(rng.integers(8)))
            else:
                name, value, strb = random_write(rng)
                stim.write(name, value, strb, setup=setup)
            cycle = stim.bus_free + int(rng.integers(0, 4))
        if rng.random() < 0.08:
            first = max(stim.bus_free, h + 2) + int(rng.integers(0, 4))
            length = int(rng.integers(1, 5))
            if first + length - 1 <= h + 46:
                kind = ("areset", "preset", "both")[int(rng.integers(3))]
                getattr(stim, kind)(first, length)
                stim.bus_free = max(stim.bus_free, first + length)
                stim.resets += 1
    stim.flush()
    stim.status_reads()
    return stim


@cocotb.test()
@cocotb.parametrize(seed=[3, 11])
async def test_random_traffic(dut, seed):
    """Events, faults, register traffic and resets at random, all against the model."""
    stim = random_stimulus(seed)
    env = await run(dut, stim)
    dut._log.info("random traffic seed %d: %d slots, %d accesses, %d resets, %d frames", seed,
                  len(stim.heads), len(stim.accesses), stim.resets, len(env.headers))
    env.conclude()
