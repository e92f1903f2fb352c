# =============================================================================
# tb_jm_met.py : tq_jm_met missing energy testbench
# =============================================================================
import math
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))
import met_ref as ref  # noqa: E402
from common import tqrun  # noqa: E402

D, R = ref.D, ref.R
FRAME = D["TQJ_FRAME"]
T_START = D["TQJ_T_MET_START"]
T_RANK = D["TQJ_T_RANK"]
NSTREAM = D["TQJ_NSTREAM"]
NREG = D["TQJ_NREG"]
NRANK = D["TQJ_NRANK_FRAME"]
NSLOT = NREG * NRANK
LANE_W = D["TQJ_LANE_W"]
PT_MAX = ref.PT_MAX
PHI_MIN, PHI_MAX = ref.PHI_MIN, ref.PHI_MAX
QUADRANT_EDGES = (-720, -360, 0, 360, 719)

# an input beat b is at the unit on cycle b + 2 of its event
BEAT_DELAY = 2


# =============================================================================
# Events
# =============================================================================
def slot_cycle(slot):
    """Event cycle and lane of slot i = 18r + k (rank k of region r on stream k mod 3)."""
    region, rank = divmod(slot, NRANK)
    beat = 8 * region + 1 + rank // NSTREAM
    return beat + BEAT_DELAY, rank % NSTREAM


def empty_event():
    """108 slots of (pt, phi, use); an unused slot carries noise in pt and phi."""
    return [None] * NSLOT


def contributions(slots):
    return [(s[0], s[1]) for s in slots if s is not None and s[2]]


def place(rng, cands, spread=True):
    """Event with cands in random slots, or in slots 0, 1, ... when spread is False."""
    slots = empty_event()
    order = rng.sample(range(NSLOT), len(cands)) if spread else range(len(cands))
    for slot, (pt, phi) in zip(order, cands):
        slots[slot] = (pt, phi, 1)
    return slots


def lane_word(pt, phi, use):
    word = (pt & PT_MAX) << R["TQJ_LANE_PT"][1]
    word |= (phi & ((1 << D["TQJ_PHI_W"]) - 1)) << R["TQJ_LANE_PHI"][1]
    return word | (use << D["TQJ_LANE_USE"])


# =============================================================================
# Harness
# =============================================================================
class Bench:
    """Drives met_start and the lanes cycle by cycle and checks met_result on cycle 144."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.inputs = {}
        self.checks = {}
        self.resets = set()
        self.events = []
        self.errors = []
        self.checked = 0
        self.last_value = None
        self.segment = 0
        self.changes = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await FallingEdge(self.dut.clk)

    def add_event(self, start, slots, valid=True):
        """Schedule an event whose cycle 0 is start; valid=False keeps met_lane_valid low."""
        for slot, entry in enumerate(slots):
            cycle, lane = slot_cycle(slot)
            beat = self.inputs.setdefault(start + cycle, {"start": False, "valid": valid,
                                                          "lanes": [None] * NSTREAM})
            beat["lanes"][lane] = entry
        self.inputs.setdefault(start + T_START, {"start": False, "valid": valid,
                                                 "lanes": [None] * NSTREAM})["start"] = True
        cands = contributions(slots) if valid else []
        want = ref.reference(cands)
        self.checks[start + T_RANK] = (len(self.events), want)
        self.events.append({"start": start, "cands": cands, "want": want})
        return want

    def add_events(self, first, events):
        for n, slots in enumerate(events):
            self.add_event(first + n * FRAME, slots)
        return first + len(events) * FRAME

    def add_reset(self, first, length):
        """rst_n low for length cycles; checks of events cut by it are dropped."""
        self.resets.update(range(first, first + length))
        for cycle in list(self.checks):
            start = cycle - T_RANK
            if start <= first + length and cycle >= first:
                del self.checks[cycle]

    def drive(self):
        rng = self.rng
        beat = self.inputs.pop(self.cycle, None)
        word = 0
        for lane in range(NSTREAM):
            entry = beat["lanes"][lane] if beat else None
            if entry is None:
                entry = (rng.getrandbits(14), rng.randint(PHI_MIN, PHI_MAX), 0)
            word |= lane_word(*entry) << (lane * LANE_W)
        self.dut.met_lanes.value = word
        self.dut.met_start.value = int(bool(beat and beat["start"]))
        self.dut.met_lane_valid.value = int(bool(beat and beat["valid"]))
        self.dut.rst_n.value = int(self.cycle not in self.resets)

    def sample(self):
        value = self.dut.met_result.value.to_unsigned()
        if self.cycle - 1 in self.resets:
            self.segment += 1
        elif value != self.last_value:
            self.changes.append((self.segment, self.cycle))
        self.last_value = value
        check = self.checks.pop(self.cycle, None)
        if check is None:
            return
        index, want = check
        self.checked += 1
        self.events[index]["got"] = ref.unpack(value)
        if value != ref.pack(want):
            got = ref.unpack(value)
            shown = {k: want[k] for k in got}
            self.errors.append(f"event {index} (start {self.events[index]['start']}, "
                               f"{len(self.events[index]['cands'])} candidates, "
                               f"AX {want['ax']} AY {want['ay']} FX {want['fx']} FY {want['fy']}): "
                               f"got {got}, want {shown}")

    async def run(self, extra=0):
        """Run until every scheduled check is done."""
        end = max(list(self.checks) + list(self.inputs) + [self.cycle]) + 1 + extra
        while self.cycle < end:
            self.sample()
            self.drive()
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    def finish(self, min_checked):
        assert not self.errors, "\n".join(self.errors[:20]) + f"\n{len(self.errors)} mismatches"
        assert not self.checks, f"{len(self.checks)} checks never ran"
        assert self.checked >= min_checked, f"only {self.checked} events checked"
        self.dut._log.info(f"{self.checked} events checked")

        # one update of met_result per event at most, outside resets
        gaps = [b[1] - a[1] for a, b in zip(self.changes, self.changes[1:]) if a[0] == b[0]]
        assert all(g >= FRAME for g in gaps), f"met_result changed {min(gaps)} cycles apart"
        return self.checked


async def begin(dut, seed, reset=4):
    bench = Bench(dut, seed)
    bench.resets.update(range(reset))
    await bench.start()
    return bench


# =============================================================================
# Stimulus
# =============================================================================
def soft_pt(rng):
    return min(PT_MAX, int(rng.expovariate(1.0 / 12.0)))


def random_event(rng):
    """Pile-up of soft candidates with a few hard jets, and some unused slots."""
    slots = empty_event()
    count = rng.choice([0, 1, 2, rng.randint(3, 30), rng.randint(30, NSLOT), NSLOT])
    jets = [(rng.randint(PHI_MIN, PHI_MAX), rng.choice([50, 400, 2000, 8000]))
            for _ in range(rng.randint(0, 3))]
    for slot in rng.sample(range(NSLOT), count):
        if jets and rng.random() < 0.3:
            centre, scale = rng.choice(jets)
            pt = min(PT_MAX, int(rng.expovariate(1.0 / scale)))
            phi = centre + rng.randint(-60, 60)
            phi = (phi - PHI_MIN) % (PHI_MAX - PHI_MIN + 1) + PHI_MIN
        else:
            pt = soft_pt(rng)
            phi = rng.randint(PHI_MIN, PHI_MAX)
        slots[slot] = (pt, phi, int(rng.random() < 0.85))
    return slots


def compensated(phi):
    """36 candidates at phi cancelled by 72 at the axes to within half a table step.

    A table entry one off moves AX or AY by 36 x 16383, about 288 units of FX,
    so the small remaining vector shows every entry that phi reads.
    """
    group = NSLOT // 3
    main = group * PT_MAX
    c, s = ref.cos_sin(phi)
    cands = [(PT_MAX, phi)] * group
    for value, plus, minus in ((c, 720, 0), (s, -360, 360)):
        total = (main * value + 16384) // 32768
        axis = plus if total >= 0 else minus
        total = abs(total)
        for _ in range(group):
            share = min(PT_MAX, total)
            cands.append((share, axis))
            total -= share
        assert total == 0
    return cands


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def quadrant_boundaries(dut):
    """Single candidates on and next to every quadrant edge and at the ends of the phi field."""
    bench = await begin(dut, 1)
    rng = bench.rng
    phis = sorted({p + d for p in QUADRANT_EDGES for d in (-1, 0, 1)} | {PHI_MIN, PHI_MAX, 720 - 1440})
    phis = [p for p in phis if PHI_MIN <= p <= PHI_MAX]
    events = []
    for phi in phis:
        for pt in (1, 7, rng.randint(100, 5000), PT_MAX):
            events.append(place(rng, [(pt, phi)]))
    bench.add_events(10, events)
    await bench.run()

    # the edges themselves give exact axis values
    for phi, want in ((-720, (-PT_MAX, 0)), (-360, (0, -PT_MAX)), (0, (PT_MAX, 0)),
                      (360, (0, PT_MAX))):
        got = ref.reference([(PT_MAX, phi)])
        assert (got["px"], got["py"]) == want
    assert bench.finish(len(events)) == len(events)


@cocotb.test()
async def table_sweep(dut):
    """Every phi value from -1024 to 1023, each table read made visible by cancellation."""
    bench = await begin(dut, 2)
    events = [place(bench.rng, compensated(phi)) for phi in range(PHI_MIN, PHI_MAX + 1)]
    assert all(abs(e["fx"]) <= 8 and abs(e["fy"]) <= 8
               for e in (ref.reference(contributions(s)) for s in events))
    bench.add_events(5, events)
    await bench.run()
    assert bench.finish(len(events)) == len(events)


@cocotb.test()
async def zero_vector(dut):
    """Empty events, exact cancellation, and vectors on the axes."""
    bench = await begin(dut, 3)
    rng = bench.rng
    cases = []

    # no contribution at all
    cases.append(empty_event())
    cases.append([(rng.getrandbits(14), rng.randint(PHI_MIN, PHI_MAX), 0) for _ in range(NSLOT)])
    cases.append([(0, rng.randint(PHI_MIN, PHI_MAX), 1) for _ in range(NSLOT)])

    # opposite pairs cancel exactly, so FX and FY are zero with sumET not zero
    for pairs in (1, 5, 54):
        cands = []
        for _ in range(pairs):
            pt = rng.randint(1, PT_MAX)
            phi = rng.randint(-720, 303)
            cands += [(pt, phi), (pt, phi + 720)]
        cases.append(place(rng, cands))

    # AY of -143 rounds to FY = 0
    cases.append(place(rng, [(1, 0), (1, -719)]))

    # one axis zero, the other not
    for phi in (0, 720 - 1440, 360, -360):
        for pt in (1, 2, 1000, PT_MAX):
            cases.append(place(rng, [(pt, phi)]))
    cases.append(place(rng, [(PT_MAX, 0), (PT_MAX, 0), (5, 360), (5, -360)]))

    wants = [ref.reference(contributions(s)) for s in cases]
    assert sum(1 for w in wants if w["fx"] == 0 and w["fy"] == 0 and w["sumet"]) >= 4
    assert any(w["fx"] == 0 and w["fy"] != 0 for w in wants)
    assert any(w["fy"] == 0 and w["fx"] < 0 for w in wants)
    assert any(w["fy"] == 0 and w["fx"] > 0 for w in wants)

    # lanes marked for use but with met_lane_valid low
    end = bench.add_events(7, cases)
    bench.add_event(end, place(rng, [(PT_MAX, 33)] * 20), valid=False)
    bench.add_event(end + FRAME, place(rng, [(PT_MAX, 33)] * 20))
    await bench.run()
    assert bench.finish(len(cases) + 2) == len(cases) + 2


@cocotb.test()
async def full_scale(dut):
    """Full-scale events and the edges of px, py, sumET and MET saturation."""
    bench = await begin(dut, 4)
    rng = bench.rng
    cases = []
    for phi in (0, 180, 360, -360, -720, 719, PHI_MIN, PHI_MAX, rng.randint(PHI_MIN, PHI_MAX)):
        cases.append(place(rng, [(PT_MAX, phi)] * NSLOT))
    for _ in range(4):
        cases.append(place(rng, [(PT_MAX, rng.randint(PHI_MIN, PHI_MAX)) for _ in range(NSLOT)]))

    def split(total, phi):
        out = []
        while total:
            share = min(PT_MAX, total)
            out.append((share, phi))
            total -= share
        return out

    # px and py on either side of their limits
    for phi, totals in ((0, (32767, 32768)), (-720, (32768, 32769)),
                        (360, (32767, 32768)), (-360, (32768, 32769))):
        for total in totals:
            cases.append(place(rng, split(total, phi)))

    # sumET at 65535 and 65536 with px and py near zero
    for total in (65535, 65536):
        half = total // 2
        cases.append(place(rng, split(half, 0) + split(total - half, -720)))

    # MET on either side of 65535
    raw = {}
    for total in range(65400, 65700):
        fx = (1024 - total * 32768) >> 11
        raw[total] = (ref.vector(fx, 0)[0], ref.vector(fx, 0)[2])
    edge = [t for t in raw if raw[t] == (65535, False)][-1]
    cases.append(place(rng, split(edge, 0)))
    cases.append(place(rng, split(edge + 1, 0)))

    wants = [ref.reference(contributions(s)) for s in cases]
    assert any(w["px"] == 32767 and not w["sat"] for w in wants)
    assert any(w["px"] == -32768 and not w["sat"] for w in wants)
    assert any(w["sumet"] == 65535 and not w["sat"] for w in wants)
    assert any(w["sat"] and w["sumet"] == 65535 and abs(w["px"]) < 10 for w in wants)
    bench.add_events(3, cases)
    await bench.run()
    assert bench.finish(len(cases)) == len(cases)


@cocotb.test()
async def single_candidate(dut):
    """One random candidate per event in a random slot, other slots unused."""
    bench = await begin(dut, 5)
    rng = bench.rng
    cases = []
    for _ in range(300):
        pt = rng.choice([1, PT_MAX, rng.randint(1, 200), rng.randint(1, PT_MAX)])
        cases.append(place(rng, [(pt, rng.randint(PHI_MIN, PHI_MAX))]))
    bench.add_events(11, cases)
    await bench.run()
    assert bench.finish(len(cases)) == len(cases)


@cocotb.test()
async def random_events(dut):
    """Pile-up events with hard jets, back to back."""
    bench = await begin(dut, 6)
    cases = [random_event(bench.rng) for _ in range(500)]
    bench.add_events(2, cases)
    await bench.run()
    assert bench.finish(len(cases)) == len(cases)


@cocotb.test()
async def reset_mid_event(dut):
    """rst_n in mid-event, then events from the cycle after reset and at odd offsets."""
    bench = await begin(dut, 7)
    rng = bench.rng
    cycle = 5
    for trial in range(12):
        cycle = bench.add_events(cycle, [random_event(rng) for _ in range(rng.randint(1, 4))])
        cut = cycle - FRAME + rng.randint(0, FRAME + T_RANK)
        length = rng.randint(1, 3)
        bench.add_reset(cut, length)

        # met_start on the first cycle after the reset, or later
        restart = cut + length - T_START + (0 if trial % 3 == 0 else rng.randint(1, 100))
        for stale in [c for c in bench.inputs if c >= cut]:
            del bench.inputs[stale]
        cycle = restart
    bench.add_events(cycle, [random_event(rng) for _ in range(3)])
    await bench.run()
    bench.finish(12)


@cocotb.test()
async def accuracy(dut):
    """Magnitude and angle against double precision where MET is at least 40 LSB."""
    bench = await begin(dut, 8)
    rng = bench.rng
    cases = []
    for _ in range(700):
        kind = rng.random()
        if kind < 0.4:
            cases.append(random_event(rng))
        elif kind < 0.7:
            count = rng.randint(1, 8)
            cases.append(place(rng, [(rng.randint(1, PT_MAX // 4), rng.randint(PHI_MIN, PHI_MAX))
                                     for _ in range(count)]))
        else:
            # magnitudes just above the 40 LSB floor
            phi = rng.randint(PHI_MIN, PHI_MAX)
            cases.append(place(rng, [(rng.randint(40, 120), phi)] + [
                (soft_pt(rng), rng.randint(PHI_MIN, PHI_MAX)) for _ in range(rng.randint(0, 3))]))
    bench.add_events(1, cases)
    await bench.run()
    bench.finish(len(cases))

    worst_mag = worst_ratio = worst_angle = 0.0
    sum_mag = sum_angle = 0.0
    count = 0
    for event in bench.events:
        mag, angle = ref.exact(event["cands"])
        if mag < 40 or mag > 65535:
            continue
        got = event["got"]
        error_mag = abs(got["met"] - mag)
        error_angle = ref.angle_error(got["phi"], angle)
        worst_mag = max(worst_mag, error_mag)
        worst_ratio = max(worst_ratio, error_mag / (0.01 * mag + 1))
        worst_angle = max(worst_angle, error_angle)
        sum_mag += error_mag
        sum_angle += error_angle
        count += 1
    dut._log.info(f"accuracy over {count} events with MET >= 40 LSB: magnitude error max "
                  f"{worst_mag:.3f} LSB, mean {sum_mag / count:.3f} LSB, max "
                  f"{worst_ratio:.3f} of the 1% + 1 LSB limit; angle error max "
                  f"{worst_angle:.3f} LSB, mean {sum_angle / count:.3f} LSB")
    assert count >= 300
    assert worst_ratio <= 1.0, "magnitude outside 1% + 1 LSB"
    assert worst_angle <= 2.0, "angle outside 2 LSB"


if __name__ == "__main__":
    sources = tqrun.read_filelist(tqrun.RTL / "tq_jm_met.f")
    sources.append(str(tqrun.ROOT / "dv" / "sva" / "tq_jm_met_chk.sv"))
    tqrun.run_bench("jm_met", "tq_jm_met", sources, "tb_jm_met", HERE)
