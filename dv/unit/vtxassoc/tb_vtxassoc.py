# =============================================================================
# tb_vtxassoc.py : tq_vtxassoc unit testbench
# =============================================================================
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

# -----------------------------------------------------------------------------
# Sizes, layouts and schedule
# -----------------------------------------------------------------------------
NCH = 22
NNE = 27
NREG = 6
CH_W = 50
NE_W = 47
CH_Z0 = 34
CH_VALID = 48
CH_VTX = 49
Z0_W = 10

CFG_W = 497
CFG_Z0_WIN = 60
CFG_Z0_DEF = 70

FRAME = 48
REGION_CYC = 8
T_OPEN = 1
T_LAST = 72
T_FREEZE = 74
T_FRZ_OUT = 75
T_IN = 79
T_REL = 80
T_OUT = 81
STAT_DELAY = 2


def field(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def get(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------
class Event:
    def __init__(self, number, cycle0, bx, epoch):
        self.number = number
        self.cycle0 = cycle0
        self.bx = bx
        self.tag = (number & 0xFF) | (epoch << 8)
        self.epoch = epoch
        self.z0 = None


def classify(events, cycle, bx):
    """Outcome of a vertex word presented at the port on this cycle."""
    # the link is ignored until the first slot opens after reset
    if all(ev.cycle0 > cycle for ev in events):
        return "ignored", None
    for ev in events:
        age = cycle - ev.cycle0
        # the slot lives until the event two later reopens it
        reopened = ev.number + 2 < len(events) and age >= 2 * FRAME
        if age >= 0 and not reopened and ev.bx == bx:
            if age > T_LAST:
                return "late", ev
            return ("dup" if ev.z0 is not None else "store"), ev
    return "unmatched", None


def window_flags(ch_bus, z0, win):
    out = 0
    for k in range(NCH):
        rec = get(ch_bus, k * CH_W, CH_W)
        valid = get(rec, CH_VALID, 1)
        dz = signed(get(rec, CH_Z0, Z0_W), Z0_W) - z0
        vtx = int(bool(valid) and abs(dz) <= win)
        rec = (rec & ~(1 << CH_VTX)) | (vtx << CH_VTX)
        out |= rec << (k * CH_W)
    return out


def cfg_word(rng, win, default):
    word = rng.getrandbits(CFG_W)
    word &= ~(((1 << 20) - 1) << CFG_Z0_WIN)
    return word | field(win, CFG_Z0_WIN, 10) | field(default, CFG_Z0_DEF, 10)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, rng, banks):
        self.dut = dut
        self.rng = rng
        self.banks = banks
        self.events = []
        self.words = {}
        self.regions = {}

    def add_event(self, epoch=0, bx=None):
        number = len(self.events)
        cycle0 = 8 + FRAME * number
        if bx is None:
            bx = (100 + 6 * number) % 4096
        self.events.append(Event(number, cycle0, bx, epoch))
        return self.events[-1]

    def add_word(self, cycle, bx, z0):
        assert cycle not in self.words
        self.words[cycle] = (bx, z0)

    def region_records(self, ev, r):
        """Charged records with z0 placed around the event's likely vertex."""
        rng = self.rng
        centre = ev.frozen[0]
        win = self.banks[ev.epoch][0]
        chs = 0
        for k in range(NCH):
            rec = rng.getrandbits(CH_W)
            pick = rng.randrange(6)
            if pick == 0:
                z0 = centre + win
            elif pick == 1:
                z0 = centre - win
            elif pick == 2:
                z0 = centre + win + 1
            elif pick == 3:
                z0 = centre - win - 1
            else:
                z0 = rng.randrange(-512, 512)
            z0 = max(-512, min(511, z0))
            rec = (rec & ~(((1 << Z0_W) - 1) << CH_Z0)) | field(z0, CH_Z0, Z0_W)
            chs |= rec << (k * CH_W)
        return chs, rng.getrandbits(NNE * NE_W)

    async def run(self, resets=(), first=0, end=None):
        dut = self.dut
        rng = self.rng
        errors = []
        counts = {"late": 0, "unmatched": 0, "dup": 0}
        stat_expect = {}
        frz_expect = {}
        va_expect = {}
        by_cycle = {}
        for ev in self.events:
            c0 = ev.cycle0
            by_cycle.setdefault(c0 + T_OPEN, []).append(("open", ev))
            by_cycle.setdefault(c0 + T_FREEZE, []).append(("freeze", ev))
            for r in range(NREG):
                by_cycle.setdefault(c0 + T_IN + REGION_CYC * r, []).append(("start", ev, r))
                by_cycle.setdefault(c0 + T_REL + REGION_CYC * r, []).append(("rel", ev, r))
        if end is None:
            end = self.events[-1].cycle0 + T_OUT + REGION_CYC * NREG + 8
        held = None
        shown = None

        for cycle in range(first, end):
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0 if cycle in resets else 1

            # vertex port
            if cycle in self.words:
                bx, z0 = self.words[cycle]
                outcome, ev = classify(self.events, cycle, bx)
                if outcome == "store":
                    ev.z0 = z0
                elif outcome != "ignored":
                    counts[outcome] += 1
                    stat_expect[cycle + STAT_DELAY] = outcome
                dut.s_vtx_tvalid.value = 1
                dut.s_vtx_tdata.value = (rng.getrandbits(42) << 22) | field(z0, 12, 10) | bx
            else:
                dut.s_vtx_tvalid.value = 0
                dut.s_vtx_tdata.value = rng.getrandbits(64)
            dut.s_vtx_tlast.value = rng.randrange(2)

            # strobes
            dut.vtx_open.value = 0
            dut.vtx_freeze.value = 0
            dut.vtx_start.value = 0
            dut.vtx_rel.value = 0
            dut.vtx_open_tag.value = rng.randrange(512)
            dut.vtx_open_bx.value = rng.randrange(4096)
            dut.vtx_freeze_tag.value = rng.randrange(512)
            dut.vtx_region.value = rng.randrange(8)
            dut.vtx_tag.value = rng.randrange(512)
            dut.vtx_rel_region.value = rng.randrange(8)
            dut.vtx_rel_tag.value = rng.randrange(512)
            # like tq_link, a region stays on lk_ch and lk_ne from its vtx_start
            # through its vtx_rel, and the bus is noise otherwise
            if shown is None:
                dut.lk_ch.value = rng.getrandbits(NCH * CH_W)
                dut.lk_ne.value = rng.getrandbits(NNE * NE_W)
            else:
                dut.lk_ch.value = shown[0]
                dut.lk_ne.value = shown[1]
            for act in by_cycle.get(cycle, []):
                kind, ev = act[0], act[1]
                if kind == "open":
                    dut.vtx_open.value = 1
                    dut.vtx_open_tag.value = ev.tag
                    dut.vtx_open_bx.value = ev.bx
                elif kind == "freeze":
                    dut.vtx_freeze.value = 1
                    dut.vtx_freeze_tag.value = ev.tag
                    missing = ev.z0 is None
                    z0 = self.banks[ev.epoch][1] if missing else ev.z0
                    ev.frozen = (signed(z0, Z0_W), int(missing))
                    frz_expect[cycle + 1] = (ev.tag, z0 & 0x3FF, int(missing))
                elif kind == "start":
                    r = act[2]
                    chs, nes = self.region_records(ev, r)
                    held = (ev, r, chs, nes)
                    shown = (chs, nes)
                    dut.vtx_start.value = 1
                    dut.vtx_region.value = r
                    dut.vtx_tag.value = ev.tag
                    dut.lk_ch.value = chs
                    dut.lk_ne.value = nes
                else:
                    r = act[2]
                    dut.vtx_rel.value = 1
                    dut.vtx_rel_region.value = r
                    dut.vtx_rel_tag.value = ev.tag
                    assert held[0] is ev and held[1] == r
                    shown = None
                    z0, missing = ev.frozen
                    win = self.banks[ev.epoch][0]
                    va_expect[cycle + 1] = (r, ev.tag, ev.tag, z0 & 0x3FF, missing,
                                            window_flags(held[2], z0, win), held[3])

            # outputs of this cycle
            got_va = int(dut.va_valid.value)
            if cycle in va_expect:
                want = va_expect[cycle]
                got = (int(dut.va_region.value), int(dut.va_tag.value),
                       int(dut.va_vtx_tag.value), int(dut.va_z0.value),
                       int(dut.va_vtx_missing.value), int(dut.va_ch.value),
                       int(dut.va_ne.value))
                if not got_va:
                    errors.append(f"cycle {cycle}: va_valid missing")
                for name, g, w in zip(("region", "tag", "vtx_tag", "z0", "missing", "ch", "ne"),
                                      got, want):
                    if g != w:
                        errors.append(f"cycle {cycle}: va_{name} {g:x}, expected {w:x}")
            elif got_va:
                errors.append(f"cycle {cycle}: unexpected va_valid")

            got_frz = int(dut.vtx_frz_valid.value)
            if cycle in frz_expect:
                got = (int(dut.vtx_frz_tag.value), int(dut.vtx_frz_z0.value),
                       int(dut.vtx_frz_missing.value))
                if not got_frz or got != frz_expect[cycle]:
                    errors.append(f"cycle {cycle}: frozen {got_frz} {got}, "
                                  f"expected {frz_expect[cycle]}")
            elif got_frz:
                errors.append(f"cycle {cycle}: unexpected vtx_frz_valid")

            stats = {"late": int(dut.vtx_stat_late.value),
                     "unmatched": int(dut.vtx_stat_unmatched.value),
                     "dup": int(dut.vtx_stat_dup.value)}
            for name, value in stats.items():
                want = int(stat_expect.get(cycle) == name)
                if value != want:
                    errors.append(f"cycle {cycle}: vtx_stat_{name} {value}, expected {want}")

        for line in errors[:20]:
            dut._log.error(line)
        assert not errors, f"{len(errors)} mismatches"
        return counts


async def setup(dut, seed, banks):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
    dut.cfg_bank0.value = cfg_word(rng, *banks[0])
    dut.cfg_bank1.value = cfg_word(rng, *banks[1])
    dut.rst_n.value = 0
    for name in ("vtx_open", "vtx_freeze", "vtx_start", "vtx_rel", "s_vtx_tvalid"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return rng


BANKS = ((20, 5), (7, -300 & 0x3FF))


def bank_values():
    return tuple((win, signed(default, Z0_W)) for win, default in BANKS)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def arrival_cycles(dut):
    """Vertex on port cycle 0, 72, 73 and never, duplicates and strangers."""
    rng = await setup(dut, 21, BANKS)
    bench = Bench(dut, rng, bank_values())
    evs = [bench.add_event(epoch=(1 if k in (3, 7, 9) else 0)) for k in range(13)]
    bench.add_word(evs[0].cycle0 + 0, evs[0].bx, 33)
    bench.add_word(evs[1].cycle0 + 72, evs[1].bx, -200)
    bench.add_word(evs[2].cycle0 + 73, evs[2].bx, 17)
    # event 3 never gets a word, so it takes bank 1's default
    bench.add_word(evs[4].cycle0 + 10, evs[4].bx, 100)
    bench.add_word(evs[4].cycle0 + 20, evs[4].bx, 101)
    bench.add_word(evs[5].cycle0 + 30, 4000, 55)
    bench.add_word(evs[5].cycle0 + 40, evs[5].bx, -511)
    # present then absent, and absent then present
    bench.add_word(evs[6].cycle0 + 60, evs[6].bx, 511)
    bench.add_word(evs[9].cycle0 + 5, evs[9].bx, -7)
    # event 10's word on the cycle after its own window closes for event 8
    bench.add_word(evs[10].cycle0 + 50, evs[10].bx, 0)
    bench.add_word(evs[10].cycle0 + 60, evs[8].bx, 9)
    bench.add_word(evs[11].cycle0 + 0, evs[9].bx, 9)
    # port cycle 0 into a slot whose previous event had stored a word
    bench.add_word(evs[12].cycle0 + 0, evs[12].bx, -1)
    counts = await bench.run()
    assert counts == {"late": 1, "unmatched": 3, "dup": 1}, counts
    assert evs[3].frozen == (bank_values()[1][1], 1)


@cocotb.test()
async def random_words(dut):
    """Random arrival, overlap of two windows and drops, both epochs."""
    rng = await setup(dut, 22, BANKS)
    bench = Bench(dut, rng, bank_values())
    evs = [bench.add_event(epoch=rng.randrange(2)) for _ in range(20)]
    used = set()
    for ev in evs:
        for _ in range(rng.choice([0, 1, 1, 1, 2])):
            cycle = ev.cycle0 + rng.randrange(0, 100)
            bx = ev.bx if rng.random() < 0.85 else rng.randrange(4096)
            if cycle not in used:
                used.add(cycle)
                bench.add_word(cycle, bx, rng.randrange(-512, 512))
    counts = await bench.run()
    assert sum(counts.values()) > 0


@cocotb.test()
async def reset_mid_event(dut):
    """Reset between a stored word and its freeze, then a fresh alignment."""
    rng = await setup(dut, 23, BANKS)
    bench = Bench(dut, rng, bank_values())
    before = [bench.add_event() for _ in range(2)]
    bench.add_word(before[0].cycle0 + 5, before[0].bx, 77)
    bench.add_word(before[1].cycle0 + 3, before[1].bx, 78)
    hit = before[1].cycle0 + 20
    await bench.run(end=hit)

    # Hold reset, then realign.  A word for the old event after the reset finds
    # no slot, and the first event after it starts from empty slots.
    after = Bench(dut, rng, bank_values())
    for _ in range(3):
        after.add_event()
    for ev in after.events:
        ev.cycle0 += hit + 4
        ev.bx = (ev.bx + 1000) % 4096
    after.add_word(hit + 6, before[1].bx, 1)
    after.add_word(after.events[0].cycle0 + 2, before[1].bx, 2)
    after.add_word(after.events[1].cycle0 + 0, after.events[1].bx, -20)
    counts = await after.run(resets=range(hit, hit + 3), first=hit)
    assert after.events[0].cycle0 > hit + 6
    assert counts["unmatched"] == 1, counts
    assert after.events[0].frozen[1] == 1


if __name__ == "__main__":
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "common"))
    import tqrun

    here = pathlib.Path(__file__).resolve().parent
    sources = tqrun.read_filelist(tqrun.RTL / "tq_vtxassoc.f")
    sva = here.parents[1] / "sva" / "tq_vtxassoc_chk.sv"
    tqrun.run_bench("vtxassoc", "tq_vtxassoc", sources + [sva], "tb_vtxassoc", here)
