# =============================================================================
# tb_regbuf.py : tq_regbuf fill list and read bank testbench
# =============================================================================
import pathlib
import random
import re
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from common import tqrun  # noqa: E402


def read_defines():
    text = (tqrun.RTL / "tq_defs.vh").read_text()
    defs = {}
    for name, value in re.findall(r"`define\s+(TQ_\w+)\s+\(?(-?\d+)\)?\s*$", text, re.M):
        defs[name] = int(value)
    return defs


D = read_defines()
NREG = D["TQ_NREG"]
PT_W = D["TQ_PT_W"]
TAG_W = D["TQ_TAG_W"]
FRAME = D["TQ_FRAME"]
REGION_CYC = D["TQ_REGION_CYC"]
T_RB_RD = D["TQ_T_RB_RD"]
LANE_DELAY = 3

# name, lanes per region, record width, capacity
TYPES = [
    ("trk", D["TQ_NTRK_LINK"], D["TQ_TRK_W"], D["TQ_NTRK"]),
    ("had", D["TQ_NHAD_LINK"], D["TQ_CL_W"], D["TQ_NHAD"]),
    ("em", D["TQ_NEM_LINK"], D["TQ_CL_W"], D["TQ_NEM"]),
    ("mu", D["TQ_NMU_LINK"], D["TQ_CL_W"], D["TQ_NMU"]),
]


# =============================================================================
# Reference model
# =============================================================================
def model_list(objects, capacity):
    """Objects as (pt, cycle, lane, record): stable sort by pT, then truncate."""
    ordered = sorted(objects, key=lambda o: (-o[0], o[1], o[2]))
    return [o[3] for o in ordered[:capacity]]


class Plan:
    """Per-cycle stimulus and the expected read-bank outputs."""

    def __init__(self):
        self.drive = {}
        self.expect = {}
        self.last = 0

    def cycle(self, t):
        if t not in self.drive:
            self.drive[t] = {"sof": 0, "tag": 0, "rd": None,
                             "lanes": {n: [[None] * k for _ in range(NREG)] for n, k, _, _ in TYPES}}
        self.last = max(self.last, t)
        return self.drive[t]


def make_record(rng, pt, width):
    return pt | (rng.getrandbits(width - PT_W) << PT_W)


def random_lanes(rng, density, pt_values):
    lanes = {}
    for name, nlanes, width, _ in TYPES:
        per_region = []
        for _ in range(NREG):
            count = sum(1 for _ in range(nlanes) if rng.random() < density)
            pts = sorted((pt_values(rng) for _ in range(count)), reverse=True)
            recs = [make_record(rng, pt, width) for pt in pts]
            per_region.append(recs + [None] * (nlanes - count))
        lanes[name] = per_region
    return lanes


def build_plan(rng, events, start=8, gap=lambda rng: 0, sof_objects=False):
    """events: list of (density, pt generator). Returns the plan."""
    plan = Plan()
    starts = []
    t = start
    for _ in range(len(events) + 1):
        starts.append(t)
        t += FRAME + gap(rng)
    tags = [rng.getrandbits(TAG_W) for _ in starts]
    contents = []
    for n, t0 in enumerate(starts):
        sof = t0 + LANE_DELAY
        cyc = plan.cycle(sof)
        cyc["sof"] = 1
        cyc["tag"] = tags[n]
        objects = {name: [[] for _ in range(NREG)] for name, _, _, _ in TYPES}
        if n < len(events):
            density, pt_values = events[n]
            first = 0 if sof_objects else 1
            for c in range(first, FRAME):
                lanes = random_lanes(rng, density, pt_values)
                if c == 0:
                    cyc["lanes"] = lanes
                else:
                    plan.cycle(sof + c)["lanes"] = lanes
                for name, _, _, _ in TYPES:
                    for r in range(NREG):
                        for k, rec in enumerate(lanes[name][r]):
                            if rec is not None:
                                objects[name][r].append((rec & ((1 << PT_W) - 1), c, k, rec))
        contents.append(objects)

    # read each region on its fixed cycle after the next event's lane_sof
    for n in range(len(events)):
        load = starts[n + 1] + LANE_DELAY
        for r in range(NREG):
            rd = load + 1 + REGION_CYC * r
            plan.cycle(rd)["rd"] = (r, tags[n])
            plan.expect[rd + 1] = (r, tags[n], {name: model_list(contents[n][name][r], cap)
                                                for name, _, _, cap in TYPES})
    plan.last += 4
    return plan


# =============================================================================
# Driver and monitor
# =============================================================================
def pack_lanes(per_region, nlanes, width):
    data = 0
    valid = 0
    for r, recs in enumerate(per_region):
        for k, rec in enumerate(recs):
            if rec is not None:
                data |= rec << ((r * nlanes + k) * width)
                valid |= 1 << (r * nlanes + k)
    return data, valid


def idle_inputs(dut):
    dut.lane_sof.value = 0
    dut.lane_tag.value = 0
    dut.rb_rd.value = 0
    dut.rb_rd_region.value = 0
    dut.rb_rd_tag.value = 0
    for name, _, _, _ in TYPES:
        getattr(dut, f"lane_{name}").value = 0
        getattr(dut, f"lane_{name}_valid").value = 0


async def reset(dut, cycles=3):
    await FallingEdge(dut.clk)
    idle_inputs(dut)
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def check_read(dut, t, expect, errors):
    valid = int(dut.rb_valid.value)
    if t not in expect:
        if valid:
            errors.append(f"cycle {t}: rb_valid without a read")
        return 0
    region, tag, lists = expect[t]
    if not valid:
        errors.append(f"cycle {t}: rb_valid missing for region {region}")
        return 1
    if int(dut.rb_region.value) != region:
        errors.append(f"cycle {t}: rb_region {int(dut.rb_region.value)} != {region}")
    if int(dut.rb_tag.value) != tag:
        errors.append(f"cycle {t}: rb_tag {int(dut.rb_tag.value):#x} != {tag:#x}")
    for name, _, width, cap in TYPES:
        data = getattr(dut, f"rb_{name}").value.to_unsigned()
        vbits = getattr(dut, f"rb_{name}_valid").value.to_unsigned()
        want = lists[name]
        want_valid = (1 << len(want)) - 1
        if vbits != want_valid:
            errors.append(f"cycle {t}: region {region} {name} valid {vbits:#x} != {want_valid:#x}")
        for k, rec in enumerate(want):
            got = (data >> (k * width)) & ((1 << width) - 1)
            if got != rec:
                errors.append(f"cycle {t}: region {region} {name}[{k}] {got:#x} != {rec:#x}")
    return 1


async def run_plan(dut, plan, until=None, start_cycle=0):
    """Drive the plan from absolute cycle start_cycle; returns (errors, reads checked)."""
    errors = []
    reads = 0
    end = plan.last if until is None else until
    for t in range(start_cycle, end + 1):
        await FallingEdge(dut.clk)
        cyc = plan.drive.get(t)
        idle_inputs(dut)
        if cyc is not None:
            dut.lane_sof.value = cyc["sof"]
            dut.lane_tag.value = cyc["tag"]
            for name, nlanes, width, _ in TYPES:
                data, valid = pack_lanes(cyc["lanes"][name], nlanes, width)
                getattr(dut, f"lane_{name}").value = data
                getattr(dut, f"lane_{name}_valid").value = valid
            if cyc["rd"] is not None:
                dut.rb_rd.value = 1
                dut.rb_rd_region.value = cyc["rd"][0]
                dut.rb_rd_tag.value = cyc["rd"][1]
        await RisingEdge(dut.clk)
        await ReadOnly()
        reads += check_read(dut, t + 1, plan.expect, errors)
    return errors, reads


async def setup(dut):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)


def report(dut, errors, reads, expected_reads):
    for e in errors[:20]:
        dut._log.error(e)
    assert reads == expected_reads, f"{reads} reads checked, {expected_reads} planned"
    assert not errors, f"{len(errors)} mismatches"


def wide_pt(rng):
    return rng.getrandbits(PT_W)


def narrow_pt(rng):
    return rng.choice([0, 40, 41, 42, (1 << PT_W) - 1])


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_random_occupancy(dut):
    """Random lanes at low to full occupancy, back-to-back events."""
    rng = random.Random(11)
    await setup(dut)
    events = [(d, wide_pt) for d in (0.0, 0.05, 0.2, 0.5, 1.0, 0.3, 0.9, 0.1)]
    plan = build_plan(rng, events)
    errors, reads = await run_plan(dut, plan)
    report(dut, errors, reads, len(plan.expect))


@cocotb.test()
async def test_equal_pt_ties(dut):
    """Few distinct pT values, so ties across cycles and lanes decide the order."""
    rng = random.Random(12)
    await setup(dut)
    events = [(d, narrow_pt) for d in (0.1, 0.4, 1.0, 0.05)]
    plan = build_plan(rng, events)
    errors, reads = await run_plan(dut, plan)
    report(dut, errors, reads, len(plan.expect))


@cocotb.test()
async def test_overflow_full(dut):
    """Every lane valid on every cycle, with rising and falling pT."""
    rng = random.Random(13)
    await setup(dut)
    ramp = iter(range(10**6))
    events = [(1.0, wide_pt), (1.0, lambda r: next(ramp) % (1 << PT_W)),
              (1.0, lambda r: (1 << PT_W) - 1 - (next(ramp) % (1 << PT_W))), (1.0, narrow_pt)]
    plan = build_plan(rng, events)
    errors, reads = await run_plan(dut, plan)
    report(dut, errors, reads, len(plan.expect))


@cocotb.test()
async def test_sof_lanes_and_gaps(dut):
    """Objects on the lane_sof cycle join the new event, and gaps between frames."""
    rng = random.Random(14)
    await setup(dut)
    events = [(d, wide_pt) for d in (0.3, 0.8, 0.2, 0.6, 0.4)]
    plan = build_plan(rng, events, gap=lambda r: r.choice([0, 1, 7, 30]), sof_objects=True)
    errors, reads = await run_plan(dut, plan)
    report(dut, errors, reads, len(plan.expect))


@cocotb.test()
async def test_directed_order(dut):
    """Hand-built order of one region against the stated tie rules."""
    await setup(dut)
    plan = Plan()
    t0 = 8
    sof = t0 + LANE_DELAY
    plan.cycle(sof)["sof"] = 1
    plan.cycle(sof)["tag"] = 0x155
    rec = {}

    def put(c, name, region, lanes):
        width = dict((n, w) for n, _, w, _ in TYPES)[name]
        nlanes = dict((n, k) for n, k, _, _ in TYPES)[name]
        row = []
        for pt, label in lanes:
            rec[label] = pt | (label << PT_W)
            assert rec[label] < (1 << width)
            row.append(rec[label])
        plan.cycle(sof + c)["lanes"][name][region] = row + [None] * (nlanes - len(row))

    # region 4 tracks: equal pT across cycles and lanes
    put(1, "trk", 4, [(50, 1)])
    put(2, "trk", 4, [(50, 2), (50, 3)])
    put(3, "trk", 4, [(60, 4), (50, 5), (10, 6)])
    # region 2 muons: three objects, capacity two
    put(1, "mu", 2, [(7, 7)])
    put(5, "mu", 2, [(7, 8)])
    put(9, "mu", 2, [(9, 9)])
    # region 0 EM: lane 1 beats the held entry but lane 0 does not
    put(2, "em", 0, [(30, 10)])
    put(4, "em", 0, [(30, 11), (20, 12)])
    put(6, "em", 0, [(40, 13), (30, 14)])

    nxt = sof + FRAME
    plan.cycle(nxt)["sof"] = 1
    expected = {
        4: {"trk": [4, 1, 2, 3, 5, 6], "had": [], "em": [], "mu": []},
        2: {"trk": [], "had": [], "em": [], "mu": [9, 7]},
        0: {"trk": [], "had": [], "em": [13, 10, 11, 14, 12], "mu": []},
    }
    for r in range(NREG):
        rd = nxt + 1 + REGION_CYC * r
        plan.cycle(rd)["rd"] = (r, 0x155)
        labels = expected.get(r, {"trk": [], "had": [], "em": [], "mu": []})
        plan.expect[rd + 1] = (r, 0x155, {n: [rec[x] for x in labels[n]] for n in labels})
    plan.last += 2
    errors, reads = await run_plan(dut, plan)
    report(dut, errors, reads, NREG)


@cocotb.test()
async def test_reset_mid_event(dut):
    """Reset in mid-event empties the fill lists and the bank valids."""
    rng = random.Random(15)
    await setup(dut)
    busy = build_plan(rng, [(1.0, wide_pt)] * 2)
    cut = busy.last // 2
    errors, _ = await run_plan(dut, busy, until=cut)
    await reset(dut, cycles=2)
    plan = build_plan(rng, [(0.0, wide_pt), (0.5, wide_pt), (1.0, narrow_pt)], start=0)
    more, reads = await run_plan(dut, plan)
    report(dut, errors + more, reads, len(plan.expect))


if __name__ == "__main__":
    sources = tqrun.read_filelist(tqrun.RTL / "tq_regbuf.f")
    sources.append(str(tqrun.ROOT / "dv" / "sva" / "tq_regbuf_chk.sv"))
    tqrun.run_bench("regbuf", "tq_regbuf", sources, "tb_regbuf", HERE)
