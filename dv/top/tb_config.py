# =============================================================================
# tb_config.py : tq_pfc configuration, register and reset tests
# =============================================================================
import math
import pathlib
import sys

import cocotb

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from topenv import (APB_CYCLES, CTRL_CLEAR, CTRL_COMMIT, CTRL_RESYNC, FRAME, LATENCY,  # noqa: E402
                    Config, EventSpec, Model, TopEnv, apb_read, apb_write, boot_lead,
                    config_writes, event_trace, generator, obj, set_orbits, spread_tracks,
                    status_reads)

BOOT = Config(orbit_len=4)
VERSION = 0x020
VERSION_VALUE = 1 << 8 | 0
NEW_RES = [40 + 25 * i for i in range(16)]
NEW_CDF = [min(255, int(256 * (1 - math.exp(-i / 3.0)))) for i in range(17)]


# =============================================================================
# Helpers
# =============================================================================
def heads(cfg, count):
    return [boot_lead(cfg) + FRAME * index for index in range(count)]


def table_writes(cycle, table, values, first=0):
    return [apb_write(cycle + APB_CYCLES * k, f"{table}{first + k}", value)
            for k, value in enumerate(values)]


def traffic(seed, count, missing=(), phi_ctr=0):
    gen = generator(seed)
    gen.phi_ctr = phi_ctr
    events = [gen.pileup(n_pu=30, n_jets=2) for _ in range(count)]
    for index in missing:
        events[index].vtx_cycle = None
    return events


async def run(dut, events, cfg=BOOT, accesses=(), resets=(), presets=(), lengths=None,
              gaps_seed=None):
    trace = event_trace(events, cfg.orbit_len, gaps_seed, resets, presets, cfg)
    if lengths:
        set_orbits(trace, lengths)
    env = TopEnv(dut, trace, cfg, accesses)
    await env.run()
    return env


def model_event(env, index):
    head = env.trace.event_cycles[index]
    return next((e for e in env.result.events if e["head"] == head), None)


def check_epochs(env, wanted):
    """Model epoch and header EPOCH of each listed event index."""
    for index, epoch in wanted.items():
        event = model_event(env, index)
        if event is None or event["epoch"] != epoch:
            env.fail(f"model: event {index} has epoch "
                     f"{None if event is None else event['epoch']}, test expects {epoch}")
        frame = env.frame_of(index)
        if frame is None:
            env.fail(f"event {index} gave no frame")
        elif frame.header["epoch"] != epoch:
            env.fail(f"event {index}: header EPOCH {frame.header['epoch']}, expected {epoch}")


def check_config(env, indices, cfg, what):
    for index in indices:
        event = model_event(env, index)
        if event is None or event["cfg"] != cfg:
            env.fail(f"model: event {index} does not run on the {what} configuration")


def check_visible(env, cut, indices):
    """The model's frames change when the writes from `cut` on are left out."""
    writes = [w for w in env.plan.writes if w[0] < cut]
    other = Model(Config(), mode="bit").run(env.trace, writes=writes)
    mine = {f.header_cycle: f.beats for f in env.result.frames}
    theirs = {f.header_cycle: f.beats for f in other.frames}
    changed = [i for i in indices
               if mine.get(env.trace.event_cycles[i] + LATENCY)
               != theirs.get(env.trace.event_cycles[i] + LATENCY)]
    env.expect(changed, f"model: the configuration change alters none of events {indices}")


def check_refused(env, accesses, refused):
    for access in accesses:
        env.expect(access.error == refused,
                   f"register rules: {access.describe()} on cycle {access.done} is "
                   f"{'refused' if access.error else 'accepted'}, test expects "
                   f"{'refused' if refused else 'accepted'}")


# =============================================================================
# Configuration updates
# =============================================================================
@cocotb.test()
async def test_lut_write_mid_orbit(dut):
    head = heads(BOOT, 10)
    program = table_writes(head[1] + 20, "RES", NEW_RES)
    program += table_writes(head[1] + 20 + APB_CYCLES * 16, "CDF", NEW_CDF)
    program += [apb_read(head[3] + 20, "RES3"), apb_read(head[3] + 23, "CDF5"),
                apb_write(head[3] + 30, "CTRL", CTRL_COMMIT), apb_read(head[3] + 40, "CTRL"),
                apb_read(head[4] + 10, "CTRL")]
    env = await run(dut, traffic(11, 10), accesses=program, gaps_seed=12)
    check_epochs(env, {1: 1, 2: 1, 3: 1, 4: 0, 7: 0, 8: 0})
    check_config(env, (1, 2, 3), BOOT, "boot")
    check_config(env, (4, 8), BOOT.updated(res=NEW_RES, cdf=NEW_CDF), "new")
    check_visible(env, head[1], range(4, 10))
    env.conclude()


@cocotb.test()
async def test_snapshot_cycle_writes(dut):
    head = heads(BOOT, 18)
    staged = [apb_write(head[2] + 10, "EM_THR", 40)] + table_writes(head[2] + 13, "RES", NEW_RES)

    # COMMIT set on the ing_hdr cycle of event 4 waits for event 8
    late_commit = apb_write(head[4] - 1, "CTRL", CTRL_COMMIT)

    # staging write on the ing_hdr cycle of event 8 meets the pending COMMIT
    refused = apb_write(head[8] - 1, "Z0_DEF", 77)

    # COMMIT clear on the ing_hdr cycle of event 12 does not cancel it
    second = [apb_write(head[9] + 5, "C_PTCUT", 20), apb_write(head[9] + 20, "CTRL", CTRL_COMMIT)]
    clear = apb_write(head[12] - 1, "CTRL", 0)

    # staging write on the cycle after the snapshot of event 16
    third = apb_write(head[13] + 5, "CTRL", CTRL_COMMIT)
    after = apb_write(head[16], "F_PTCUT", 3)

    program = staged + [late_commit, apb_read(head[4] + 10, "CTRL"), refused,
                        apb_read(head[8] + 10, "Z0_DEF"), apb_read(head[8] + 13, "CTRL")]
    program += second + [clear, apb_read(head[12] + 10, "CTRL"), third, after,
                         apb_read(head[16] + 10, "F_PTCUT"), apb_read(head[16] + 13, "CTRL")]
    env = await run(dut, traffic(21, 18), accesses=program, gaps_seed=22)
    env.expect(late_commit.done == head[4] + 1 and refused.done == head[8] + 1
               and clear.done == head[12] + 1 and after.done == head[16] + 2,
               "writes not placed on the ing_hdr cycles")
    check_refused(env, [refused], True)
    check_refused(env, staged + second + [after], False)
    check_epochs(env, {4: 1, 7: 1, 8: 0, 11: 0, 12: 1, 15: 1, 16: 0})
    first_set = BOOT.updated(em_thr=40, res=NEW_RES)
    check_config(env, (4, 7), BOOT, "boot")
    check_config(env, (8, 11), first_set, "first staged")
    check_config(env, (12, 16), first_set.updated(c_ptcut=20), "second staged")
    env.conclude()


@cocotb.test()
async def test_table_across_orbit_start(dut):
    head = heads(BOOT, 12)
    program = table_writes(head[3] + 20, "CDF", NEW_CDF)
    program += table_writes(head[4] + 30, "RES", NEW_RES)
    program += [apb_read(head[4] + 5, "CDF2"), apb_read(head[4] + 8, "CDF16"),
                apb_write(head[5] + 40, "CTRL", CTRL_COMMIT)]
    env = await run(dut, traffic(31, 12), accesses=program, gaps_seed=32)
    env.expect(program[0].done < head[4] < program[16].done, "table writes do not span event 4")
    check_epochs(env, {3: 1, 4: 1, 7: 1, 8: 0, 11: 0})
    check_config(env, (4, 5, 6, 7), BOOT, "boot")
    check_config(env, (8, 11), BOOT.updated(res=NEW_RES, cdf=NEW_CDF), "new")
    check_visible(env, head[5] + 40, range(8, 12))
    env.conclude()


@cocotb.test()
async def test_every_item_between_orbits(dut):
    second = Config(
        phi_ctr=200, r_had=30, r_em=10, r_mu=6, r_pmin=4, r_pmax=56, em_thr=20, z0_win=12,
        z0_def=-37, eta_fwd=300, c_med=80, c_irms=40, c_ptcut=8, f_med=20, f_irms=48,
        f_ptcut=12, orbit_len=5, res=[20 + 14 * i for i in range(16)],
        cdf=[min(255, 3 + int(256 * (1 - math.exp(-i / 3.0)))) for i in range(17)])
    third = Config(
        phi_ctr=-600, r_had=20, r_em=16, r_mu=4, r_pmin=1, r_pmax=72, em_thr=4, z0_win=30,
        z0_def=55, eta_fwd=600, c_med=40, c_irms=24, c_ptcut=2, f_med=100, f_irms=16,
        f_ptcut=6, orbit_len=6, res=[5 + 30 * i for i in range(16)],
        cdf=[min(255, 16 * i) for i in range(17)])
    for name in Config.__dataclass_fields__:
        if name != "ref_port":
            assert getattr(second, name) != getattr(BOOT, name), name
            assert getattr(third, name) != getattr(second, name), name

    head = heads(BOOT, 18)
    program = config_writes(head[0] + 20, second, BOOT)
    first_commit = apb_write(program[-1].cycle + APB_CYCLES, "CTRL", CTRL_COMMIT)
    program.append(first_commit)
    program += config_writes(head[4] + 20, third, second)
    program.append(apb_write(program[-1].cycle + APB_CYCLES, "CTRL", CTRL_COMMIT))

    # events follow the sector centre of their configuration, some without a vertex
    events = traffic(41, 4, missing=(2,))
    events += traffic(42, 5, missing=(1, 3), phi_ctr=second.phi_ctr)
    events += traffic(43, 9, missing=(1, 4), phi_ctr=third.phi_ctr)
    env = await run(dut, events, accesses=program, lengths=[4, 5, 6], gaps_seed=44)
    env.expect(first_commit.done < head[4] and program[-1].done < head[9],
               "configuration writes do not finish within their orbits")
    check_epochs(env, {0: 1, 3: 1, 4: 0, 8: 0, 9: 1, 14: 1, 15: 1})
    check_config(env, (0, 3), BOOT, "boot")
    check_config(env, (4, 8), second, "second")
    check_config(env, (9, 14, 15), third, "third")
    for index in (5, 7, 10, 13):
        event = model_event(env, index)
        env.expect(event is not None and event["vtx_miss"] == 1
                   and event["z0"] == event["cfg"].z0_def,
                   f"model: event {index} does not use the default z0 of its epoch")
    for index in (8, 9, 14, 15):
        event = model_event(env, index)
        env.expect(event is not None and event["orbit"] == (1 if index in (9, 15) else 0),
                   f"model: event {index} orbit flag does not follow the committed lengths")
    env.expect(sum(env.result.status["align_err"]) == 0,
               "model: headers disagree with the committed orbit lengths")
    env.conclude()


# =============================================================================
# Resets and resynchronisation during an update
# =============================================================================
@cocotb.test()
async def test_areset_during_update(dut):
    head = heads(BOOT, 16)

    # half a table staged, then aresetn inside event 2, re-align on event 4
    program = table_writes(head[1] + 5, "RES", NEW_RES[:8])
    resets = [(head[2] + 20, head[2] + 25)]

    # rest of the table and COMMIT, then aresetn inside event 9, re-align on 12
    program += table_writes(head[8] + 5, "RES", NEW_RES[8:], first=8)
    program += [apb_write(head[9] + 10, "CTRL", CTRL_COMMIT),
                apb_read(head[2] + 30, "STATE"), apb_read(head[4] + 30, "STATE"),
                apb_read(head[9] + 40, "CTRL"), apb_read(head[12] + 10, "CTRL"),
                apb_read(head[12] + 13, "EVENT")]
    resets.append((head[9] + 30, head[9] + 33))
    env = await run(dut, traffic(51, 16), accesses=program, resets=resets, gaps_seed=52)
    check_epochs(env, {4: 1, 5: 1, 6: 1, 12: 0, 15: 0})
    check_config(env, (4, 5, 8), BOOT, "boot")
    check_config(env, (12, 15), BOOT.updated(res=NEW_RES), "new")
    for index in (2, 3, 7, 8, 9, 10, 11):
        env.expect(env.frame_of(index) is None, f"event {index} cut by aresetn gave a frame")
    env.conclude()


@cocotb.test()
async def test_realign_keeps_committed(dut):
    head = heads(BOOT, 20)

    # half the CDF staged, resync inside event 2, re-align on event 4
    program = table_writes(head[1] + 5, "CDF", NEW_CDF[:9])
    resync = apb_write(head[2] + 13, "CTRL", CTRL_RESYNC)
    program.append(resync)

    # the other half staged, one-cycle aresetn in event 9, re-align on event 12
    program += table_writes(head[8] + 5, "CDF", NEW_CDF[9:], first=9)
    resets = [(head[9] + 10, head[9] + 10)]

    # commit the whole table for event 16
    program += [apb_read(head[4] + 2, "CDF3"), apb_read(head[12] + 20, "CDF12"),
                apb_write(head[13] + 10, "CTRL", CTRL_COMMIT)]
    env = await run(dut, traffic(61, 20), accesses=program, resets=resets, gaps_seed=62)
    env.expect(resync.done == head[2] + 15, "resync not placed in event 2")
    check_epochs(env, {4: 1, 5: 1, 6: 1, 12: 1, 15: 1, 16: 0, 19: 0})
    check_config(env, (4, 8, 12, 15), BOOT, "boot")
    check_config(env, (16, 19), BOOT.updated(cdf=NEW_CDF), "new")
    for index in (2, 3, 7, 8, 9, 10, 11):
        env.expect(env.frame_of(index) is None, f"event {index} cut by a re-alignment gave a frame")
    env.expect(program[-3].expect == NEW_CDF[3] and program[-2].expect == NEW_CDF[12],
               "model: staged CDF entries lost over the re-alignment")
    env.conclude()


@cocotb.test()
async def test_pending_commit(dut):
    head = heads(BOOT, 12)
    staged = [apb_write(head[1] + 5, "Z0_WIN", 8), apb_write(head[1] + 8, "Z0_DEF", 25)]
    refused = [apb_write(head[2] + 5, "EM_THR", 50), apb_write(head[2] + 8, "RES0", 99)]
    accepted = apb_write(head[4] + 10, "EM_THR", 50)
    program = staged + refused + [
        apb_write(head[1] + 15, "CTRL", CTRL_COMMIT), apb_read(head[2] + 2, "CTRL"),
        apb_read(head[2] + 11, "EM_THR"), apb_read(head[2] + 14, "RES0"),
        apb_write(head[2] + 20, "CTRL", 0), apb_read(head[2] + 23, "CTRL"),
        accepted, apb_read(head[4] + 13, "EM_THR"),
        apb_write(head[5] + 10, "CTRL", CTRL_COMMIT)]
    env = await run(dut, traffic(71, 12, missing=(5, 9)), accesses=program, gaps_seed=72)
    check_refused(env, refused, True)
    check_refused(env, staged + [accepted], False)
    check_epochs(env, {4: 1, 7: 1, 8: 0, 11: 0})
    check_config(env, (4, 7), BOOT, "boot")
    check_config(env, (8, 9), BOOT.updated(z0_win=8, z0_def=25, em_thr=50), "new")
    env.conclude()


@cocotb.test()
async def test_preset_mid_traffic(dut):
    boot = BOOT.updated(em_thr=30, z0_win=10, c_med=90)
    head = heads(boot, 12)
    events = traffic(81, 12, missing=(0, 1, 5, 6))
    presets = [(head[2] + 30, head[2] + 33)]
    program = [apb_write(head[1] + 5, "C_MED", 100), apb_write(head[1] + 8, "CTRL", CTRL_COMMIT),
               apb_read(head[2] + 20, "COUNT5"), apb_read(head[2] + 23, "ERR"),
               apb_read(head[2] + 26, "CTRL")]
    held = apb_read(head[2] + 29, "ID")
    program += [held, apb_read(head[2] + 40, "C_MED"), apb_read(head[2] + 43, "EM_THR"),
                apb_read(head[2] + 46, "CTRL"), apb_read(head[3] + 2, "COUNT5"),
                apb_read(head[3] + 5, "ERR"), apb_read(head[3] + 8, "STATE"),
                apb_read(head[3] + 11, "EVENT"), apb_read(head[6] + 20, "COUNT5"),
                apb_write(head[5] + 10, "CTRL", CTRL_COMMIT)]
    env = await run(dut, events, cfg=boot, accesses=program, presets=presets, gaps_seed=82)
    env.expect(held.held is not None, "the ID read is not held by presetn")
    env.expect(program[2].expect == 1, f"model: VTX_MISS before presetn is {program[2].expect}, "
                                       f"test expects 1")
    check_epochs(env, {3: 1, 4: 1, 7: 1, 8: 0})
    check_config(env, (4, 7), boot, "boot")
    check_config(env, (8, 11), BOOT.updated(orbit_len=594), "default")
    env.conclude()


@cocotb.test()
async def test_access_after_each_reset(dut):
    head = heads(BOOT, 12)
    resets = [(head[4] - 6, head[4] - 1)]
    presets = [(head[6] + 20, head[7] - 1)]
    program = [apb_write(head[4], "EM_THR", 44), apb_read(head[4] + 3, "EM_THR"),
               apb_read(head[4] + 6, "STATE"),
               apb_write(head[7], "Z0_DEF", 12), apb_read(head[7] + 3, "Z0_DEF"),
               apb_read(head[7] + 6, "EM_THR"), apb_read(head[7] + 9, "ID")]
    env = await run(dut, traffic(91, 12), accesses=program, resets=resets, presets=presets,
                    gaps_seed=92)
    env.expect(program[0].setup == resets[0][1] + 1 and program[3].setup == presets[0][1] + 1,
               "accesses not on the first cycle after the resets")
    env.expect(model_event(env, 4) is not None and model_event(env, 4)["number"] == 0,
               "model: the header right after aresetn does not align")
    env.expect(env.frame_of(4) is not None, "event 4, aligned right after aresetn, gave no frame")
    env.expect(env.frame_of(7) is not None, "event 7, right after presetn, gave no frame")
    env.conclude()


# =============================================================================
# Register rules
# =============================================================================
@cocotb.test()
async def test_refused_writes(dut):
    def cone_link(had, em, mu):
        return had | em << 8 | mu << 16

    def cone_puppi(pmin, pmax):
        return pmin | pmax << 8

    head = heads(BOOT, 10)
    cases = [
        ("CONE_LINK", cone_link(36, 4, 4), cone_link(37, 4, 4)),       # 2 R_had
        ("CONE_LINK", cone_link(20, 0, 26), cone_link(20, 0, 27)),     # R_had + 2 R_mu
        ("CONE_LINK", cone_link(12, 20, 0), cone_link(12, 21, 0)),     # R_had + 3 R_em
        ("CONE_LINK", cone_link(24, 12, 12), cone_link(24, 12, 13)),   # R_had + 2 R_em + 2 R_mu
        ("CONE_PUPPI", cone_puppi(2, 72), cone_puppi(2, 73)),          # R_pmax
        ("CONE_PUPPI", cone_puppi(40, 40), cone_puppi(41, 40)),        # R_pmin
        ("CONE_PUPPI", cone_puppi(1, 40), cone_puppi(0, 40)),          # R_pmin minimum
        ("ORBIT_LEN", 4, 3),
    ]
    program = []
    accepted = []
    refused = []
    cycle = head[0] + 5
    for name, good, bad in cases:
        accepted.append(apb_write(cycle, name, good))
        refused.append(apb_write(cycle + 3, name, bad))
        program += [accepted[-1], refused[-1], apb_read(cycle + 6, name)]
        cycle += 9
    others = [apb_write(cycle, "LATENCY", 1), apb_write(cycle + 3, 0x138, 5),
              apb_write(cycle + 6, "STATE", 3)]
    reads = [apb_read(cycle + 9, 0x1C4), apb_read(cycle + 12, 0x300), apb_read(cycle + 15, 0x026),
             apb_read(cycle + 18, "LATENCY"), apb_read(cycle + 21, "ID")]
    program += others + reads + [apb_write(head[5] + 10, "CTRL", CTRL_COMMIT)]
    env = await run(dut, traffic(101, 10), accesses=program, gaps_seed=102)
    check_refused(env, accepted, False)
    check_refused(env, refused + others + reads[:3], True)
    for access, (name, good, bad) in zip(program[2::3], cases):
        env.expect(access.expect == good, f"register rules: {name} reads 0x{access.expect:x} "
                                          f"after the refused write, test expects 0x{good:x}")
    check_epochs(env, {7: 1, 8: 0})
    check_config(env, (8, 9), BOOT.updated(r_had=24, r_em=12, r_mu=12, r_pmin=1, r_pmax=40),
                 "last accepted")
    env.conclude()


@cocotb.test()
async def test_version(dut):
    head = heads(BOOT, 6)
    reads = [apb_read(head[0] + 5, VERSION), apb_read(head[2] + 5, VERSION),
             apb_read(head[2] + 8, VERSION | 2)]
    refused = [apb_write(head[1] + 5, VERSION, 0x0000FFFF),
               apb_write(head[1] + 8, VERSION, 0x00000201, strb=0x3)]
    program = reads + refused + [apb_read(head[3] + 5, "ID"), apb_read(head[3] + 8, "LATENCY")]
    trace = event_trace(traffic(131, 6), BOOT.orbit_len, 132, cfg=BOOT)
    env = TopEnv(dut, trace, BOOT, program)

    # The shared register plan has no entry at 0x020 and predicts an unmapped
    # read there, so the VERSION reads are given the release value here.
    for access in reads:
        access.error = False
        access.expect = VERSION_VALUE
    await env.run()
    check_refused(env, reads, False)
    check_refused(env, refused, True)
    for access in reads:
        seen = access.seen["prdata"] if access.seen else None
        env.expect(seen == VERSION_VALUE, f"VERSION reads {seen}, expected 0x{VERSION_VALUE:08x}")
    for index in range(2):
        env.expect(env.frame_of(index) is not None, f"event {index} gave no frame")
    env.conclude()


@cocotb.test()
async def test_reference_port(dut):
    cfg = BOOT.updated(ref_port=5)
    events = traffic(111, 8)
    for event in events:
        event.trk[1] = (event.trk[1] + event.trk[0])[:47]
        event.trk[0] = []
        event.faults = {0: "no_header"}
    head = heads(cfg, 8)
    program = [apb_read(head[0] - 4, "STATE"), apb_read(head[1] + 10, "STATE"),
               apb_read(head[1] + 13, "REF_PORT"), apb_read(head[5] + 10, "EVENT")]
    env = await run(dut, events, cfg=cfg, accesses=program, gaps_seed=112)
    env.expect(not env.trace.ports[0], "s_trk0 carries beats")
    for index in range(8):
        env.expect(env.frame_of(index) is not None, f"event {index} gave no frame")
    env.expect(program[1].expect == 3 and program[2].expect == 5,
               "model: block not aligned on s_em0")
    env.conclude()


@cocotb.test()
async def test_counter_clear_meets_increment(dut):
    # every object inside the sector except the two placed outside
    head = heads(BOOT, 10)
    gen = generator(121)
    events = [EventSpec(trk=spread_tracks([-30, 0, 25], pt=20 + index)) for index in range(10)]
    events[0].vtx_cycle = None
    events[2].vtx_cycle = None
    events[6].vtx_cycle = None
    events[1] = gen.overflow(region=2)
    events[3] = gen.overflow(region=4)
    for index in (1, 4):
        events[index].trk[0] = [obj(20, 700, 0, 0, cycle=5)]

    vtx_miss = head[2] + 75
    drop = head[3] + 51
    outside = head[4] + 5 + 3
    clear_all = head[6] + 75
    clears = {vtx_miss: apb_write(vtx_miss - 2, "COUNT5", 1),
              drop: apb_write(drop - 2, "COUNT0", 1),
              outside: apb_write(outside - 2, "ERR", 1 << 9),
              clear_all: apb_write(clear_all - 2, "CTRL", CTRL_CLEAR)}
    program = [
        clears[vtx_miss], clears[drop],
        apb_write(head[2] + 10, "ERR", 1 << 9),
        apb_read(head[2] + 13, "ERR"),
        clears[outside], clears[clear_all],
        apb_read(vtx_miss + 1, "COUNT5"), apb_read(outside + 4, "COUNT0"),
        apb_read(outside + 1, "ERR"), apb_read(clear_all + 1, "COUNT5"),
        apb_read(clear_all + 4, "ERR"), apb_read(clear_all + 7, "COUNT0"),
    ]
    program += status_reads(head[5] + 10)
    program += status_reads(head[9] + LATENCY + FRAME)
    env = await run(dut, events, accesses=program, gaps_seed=122)

    dated = {}
    for when, name, port, amount in env.result.increments:
        dated.setdefault((when, name), 0)
        dated[(when, name)] += amount
    for cycle, name in ((vtx_miss, "vtx_missing"), (drop, "drop_trk"),
                        (outside, "out_of_sector"), (clear_all, "vtx_missing")):
        env.expect(dated.get((cycle, name), 0) > 0,
                   f"model: no {name} increment dated to cycle {cycle}")
    for cycle, access in clears.items():
        env.expect(access.done == cycle, f"{access.describe()} completes on cycle {access.done}, "
                                         f"not on the increment's cycle {cycle}")
    env.expect(program[6].expect == 1, f"model: VTX_MISS after the clear is {program[6].expect}")
    env.expect(program[7].expect == dated.get((drop, "drop_trk")),
               "model: DROP_TRK after the clear is not the increment's amount")
    env.expect(not program[3].expect & (1 << 9) and program[8].expect & (1 << 9),
               "model: ERR.OOS does not follow the clear and set rules")
    env.expect(program[10].expect == (1 << 5), f"model: ERR after CTRL.CLEAR is "
                                               f"0x{program[10].expect:x}")
    env.conclude()
