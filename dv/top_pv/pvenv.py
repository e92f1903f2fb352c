# =============================================================================
# pvenv.py : tq_pvfind top-level environment
# =============================================================================
import dataclasses
import logging
import os
import pathlib
import sys

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, with_timeout
from cocotbext.apb import ApbBus, ApbMaster

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
for _path in (ROOT / "dv" / "model", ROOT / "dv" / "common"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

from pvmodel import PvConfig, PvModel, decode_vertex, gen  # noqa: E402
from pvmodel.config import (BX_MOD, BX_STEP, FRAME, NCOUNT, REG_ID, REG_LATENCY,  # noqa: E402
                            REG_VERSION, REGISTERS)

CLOCK_PS = 3125
RESET_CYCLES = 5
LEAD = 10
NEAR = 20
STATUS = [f"COUNT{i}" for i in range(NCOUNT)] + ["ERR", "STATE", "EVENT", "ORBIT"]
COUNT_OFFSETS = {f"COUNT{i}": 0x200 + 4 * i for i in range(NCOUNT)}


def bin_shift():
    """Bin shift the bench was built with, from the runner's environment."""
    return int(os.environ.get("TQV_BIN_SHIFT", 2))


def offset_of(register):
    if isinstance(register, int):
        return register
    return COUNT_OFFSETS.get(register, REGISTERS.get(register))


def register_name(offset):
    for name, value in REGISTERS.items():
        if value == offset & 0xFFC:
            return name
    return f"offset 0x{offset:03x}"


# =============================================================================
# Stimulus
# =============================================================================
@dataclasses.dataclass
class Access:
    setup: int
    write: bool
    offset: int
    data: int = 0
    strb: int = 0xF
    prot: int = 0
    key: str = None
    error: bool = None
    expect: int = None
    seen: dict = None
    held: tuple = None

    @property
    def done(self):
        return self.setup + 2 if self.held is None else self.held[0]

    def describe(self):
        if self.write:
            return (f"write of 0x{self.data:08x} to {register_name(self.offset)} "
                    f"(strobes {self.strb:x}), setup on cycle {self.setup}")
        return f"read of {register_name(self.offset)}, setup on cycle {self.setup}"


class Stimulus:
    """Link frames, APB accesses and resets on absolute cycles.

    Cycle 0 is the first cycle after the initial reset. Frames follow an
    upstream whose BX and orbit counters start at bx0 with orbit_len events
    an orbit; a frame may override its header. predict() runs the model over
    everything placed and must come last.
    """

    def __init__(self, lead=LEAD, bx0=0, orbit_len=594, seed=0, gaps=True, noise=False,
                 boot=True):
        self.cfg = PvConfig(bin_shift=bin_shift())
        self.rng = np.random.default_rng(seed)
        self.gaps = gaps
        self.noise = noise
        self.links = [{}, {}, {}]
        self.heads = []
        self.sources = {}
        self.accesses = []
        self.aresets = []
        self.presets = []
        self.bus_free = 1
        self.next = lead
        self.upstream = {"bx0": bx0, "pos": 0, "orbit_len": orbit_len}
        self.run = None
        if boot:
            self.read("ID", key="boot.ID")
            self.read("LATENCY", key="boot.LATENCY")

    # -------------------------------------------------------------------------
    # Frames
    # -------------------------------------------------------------------------
    def upstream_header(self):
        up = self.upstream
        pos = up["pos"] % up["orbit_len"]
        return (up["bx0"] + BX_STEP * pos) % BX_MOD, int(pos == 0)

    def restart(self, bx0, orbit_len=None):
        """The upstream starts a new orbit at bx0 with its next frame."""
        self.upstream.update(bx0=bx0, pos=0)
        if orbit_len is not None:
            self.upstream["orbit_len"] = orbit_len

    def frame(self, tracks, bx=None, orbit=None, faults=None, head=None, source=None,
              gaps=None, silent=()):
        """One event on the three links; returns its header cycle. Links in silent stay idle."""
        h = self.next if head is None else int(head)
        if head is None and not self.heads:
            h = max(h, self.bus_free + 2)
        default_bx, default_orbit = self.upstream_header()
        self.upstream["pos"] += 1
        bx = default_bx if bx is None else bx
        orbit = default_orbit if orbit is None else orbit
        rng = self.rng if (self.gaps if gaps is None else gaps) else None
        for link, beats in enumerate(gen.frame_beats(tracks, bx, orbit, faults, rng)):
            if link in silent:
                continue
            for c, beat in beats.items():
                if h + c in self.links[link]:
                    raise ValueError(f"two beats on link {link} on cycle {h + c}")
                self.links[link][h + c] = beat
        self.heads.append(h)
        if source is not None:
            self.sources[h] = source
        self.next = h + FRAME
        return h

    def events(self, events, **options):
        """Generator events back to back; returns their header cycles."""
        return [self.frame(e.links, source=e, **options) for e in events]

    def silence(self, count=1):
        """count frames with nothing on any link, the upstream counting on."""
        self.upstream["pos"] += count
        self.next += FRAME * count

    def beat(self, link, cycle, tdata, tlast=0, tuser=0):
        self.links[link][cycle] = (int(tdata), int(tlast), int(tuser))

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------
    def areset(self, first, length=1):
        self.aresets.append((first, first + length - 1))

    def preset(self, first, length=1):
        self.presets.append((first, first + length - 1))

    def both(self, first, length=1):
        self.areset(first, length)
        self.preset(first, length)

    def in_preset(self, cycle):
        return any(first <= cycle <= last for first, last in self.presets)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def _setup(self, setup, at, lag):
        if at is not None:
            setup = at - lag
        if setup is None:
            setup = max(self.bus_free, self.heads[-1] + 20 if self.heads else 0)
        if setup < self.bus_free:
            raise ValueError(f"APB setup on cycle {setup} while the bus is busy until "
                             f"{self.bus_free - 1}")
        if any(self.in_preset(c) for c in range(setup, setup + 3)):
            raise ValueError(f"APB access with setup on cycle {setup} overlaps presetn")
        self.bus_free = setup + 3
        return setup

    def write(self, register, data, strb=0xF, setup=None, done=None, key=None, prot=0):
        """Write completing on done (or with setup on setup)."""
        access = Access(self._setup(setup, done, 2), True, offset_of(register),
                        int(data) & 0xFFFFFFFF, strb, prot, key)
        self.accesses.append(access)
        return access

    def read(self, register, setup=None, first=None, key=None, prot=0):
        """Read whose access phase starts on first (or with setup on setup)."""
        access = Access(self._setup(setup, first, 1), False, offset_of(register), prot=prot,
                        key=key)
        self.accesses.append(access)
        return access

    def held_read(self, register, setup, key=None):
        """Read of a constant register whose access phase meets presetn.

        pready stays low while presetn is low, so the read completes on the first
        or second cycle after presetn rises.
        """
        offset = offset_of(register)
        if offset not in (REG_ID, REG_VERSION, REG_LATENCY):
            raise ValueError("only a constant register is read through presetn")
        if setup < self.bus_free:
            raise ValueError(f"APB setup on cycle {setup} while the bus is busy")
        last = max(l for f, l in self.presets if f <= setup + 2 and l >= setup + 1)
        access = Access(setup, False, offset, key=key, held=(last + 1, last + 2))
        self.accesses.append(access)
        self.bus_free = last + 3
        return access

    def status_reads(self, key="end", setup=None):
        """Reads of every counter and of ERR, STATE, EVENT and ORBIT, by default after the
        last frame's word and its counter increment."""
        if setup is None and self.heads:
            setup = max(self.bus_free, self.heads[-1] + self.cfg.latency + 2)
        out = []
        for name in STATUS:
            out.append(self.read(name, setup=setup, key=f"{key}.{name}"))
            setup = None
        return out

    def placed(self, key):
        for access in self.accesses:
            if access.key == key:
                return access
        raise KeyError(key)

    # -------------------------------------------------------------------------
    # Prediction
    # -------------------------------------------------------------------------
    def n_cycles(self):
        ends = [self.next + self.cfg.latency + 4]
        ends += [a.setup + 5 for a in self.accesses]
        ends += [last + 2 for _, last in self.aresets + self.presets]
        return max(ends)

    def predict(self):
        writes = [(a.done, a.offset, a.data, a.strb) for a in self.accesses if a.write]
        self.run = PvModel(self.cfg.bin_shift).run(self.links, self.n_cycles(), self.aresets,
                                                   self.presets, writes)
        errors = iter(self.run.write_errors)
        for access in self.accesses:
            if access.write:
                access.error = next(errors)
            elif access.held is not None:
                access.expect, access.error = self.run.read(access.offset, access.held[0])
            else:
                access.expect, access.error = self.run.read(access.offset, access.setup + 1)
        return self.run


# =============================================================================
# Pins
# =============================================================================
class ApbPins:
    """Every APB access as the pins show it, and the pin rules of each cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.accesses = []
        self.errors = []
        self.open = None

    def sample(self, cycle):
        dut = self.dut
        psel = int(dut.psel.value)
        penable = int(dut.penable.value)
        pready = int(dut.pready.value)
        pslverr = int(dut.pslverr.value)
        prdata = dut.prdata.value.to_unsigned()
        if psel and not penable:
            self.open = {"setup": cycle, "write": bool(int(dut.pwrite.value)),
                         "offset": dut.paddr.value.to_unsigned(), "done": None,
                         "pslverr": None, "prdata": None}
            self.accesses.append(self.open)
        completing = bool(psel and penable and pready and self.open is not None)
        read_done = completing and not self.open["write"]
        if completing:
            self.open.update(done=cycle, pslverr=pslverr, prdata=prdata)
            self.open = None
        if not int(dut.presetn.value) and pready:
            self.errors.append(f"cycle {cycle}: pready high with presetn low")
        if pslverr and not (psel and penable and pready):
            self.errors.append(f"cycle {cycle}: pslverr high outside a completing cycle")
        if prdata and not read_done:
            self.errors.append(f"cycle {cycle}: prdata 0x{prdata:08x} outside a read completion")


def apb_master(dut):
    # pslverr stays off the master's bus: the environment predicts and checks
    # it per access, and the master would stop on a refused write
    bus = ApbBus.from_prefix(dut, None, optional_signals=["penable", "pstrb", "pprot"])
    master = ApbMaster(bus, dut.clk, timeout_max=64)
    master.log.setLevel(logging.WARNING)
    return master


def describe(beat):
    valid, data, last = beat
    return f"tvalid {valid} tlast {last} tdata 0x{data:016x}"


# =============================================================================
# Environment
# =============================================================================
class PvEnv:
    """One stimulus through the block, compared cycle by cycle with the model."""

    def __init__(self, dut, stim):
        self.dut = dut
        self.log = dut._log
        self.stim = stim
        self.run_model = stim.run if stim.run is not None else stim.predict()
        self.n_cycles = stim.n_cycles()
        self.failures = []
        self.mismatches = []
        self.observed = {}
        self.latencies = {}
        self.links = [tuple(getattr(dut, f"s_trk{k}_{name}")
                            for name in ("tvalid", "tdata", "tlast", "tuser")) for k in range(3)]

    def fail(self, text):
        self.failures.append(text)
        self.log.error(text)

    def expect(self, condition, text):
        if not condition:
            self.fail(text)

    def conclude(self):
        if self.failures:
            raise AssertionError(f"{len(self.failures)} check(s) failed, first: "
                                 f"{self.failures[0]}")

    # -------------------------------------------------------------------------
    # Running
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False)
        self.apb = apb_master(dut)
        for signals in self.links:
            for signal in signals:
                signal.value = 0
        dut.aresetn.value = 0
        dut.presetn.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        await with_timeout(self.cycles(), (self.n_cycles + 64) * CLOCK_PS, "ps")
        for _ in range(4):
            await RisingEdge(dut.clk)
        self.finish()

    def _windows(self, windows):
        cycles = set()
        for first, last in windows:
            cycles.update(range(first, last + 1))
        return cycles

    async def cycles(self):
        dut = self.dut
        stim = self.stim
        areset = self._windows(stim.aresets)
        preset = self._windows(stim.presets)
        queue = {}
        for access in stim.accesses:
            queue.setdefault(access.setup - 1, []).append(access)
        self.bus = ApbPins(dut)
        noise = np.random.default_rng(99)
        resets = None
        driven = [None, None, None]

        for cycle in range(self.n_cycles):
            await RisingEdge(dut.clk)

            # resets and links of this cycle
            wanted = (0 if cycle in areset else 1, 0 if cycle in preset else 1)
            if wanted != resets:
                dut.aresetn.value, dut.presetn.value = wanted
                resets = wanted
            for link in range(3):
                beat = stim.links[link].get(cycle)
                if beat is not None:
                    value = (1, beat[0], beat[1], beat[2])
                elif stim.noise:
                    # tdata, tlast and tuser are don't-care while tvalid is low
                    value = (0, int(noise.integers(0, 1 << 63)), int(noise.integers(0, 2)),
                             int(noise.integers(0, 2)))
                else:
                    value = (0, 0, 0, 0)
                if value != driven[link]:
                    for signal, bit in zip(self.links[link], value):
                        signal.value = bit
                    driven[link] = value

            await ReadOnly()
            self.sample(cycle)
            self.bus.sample(cycle)
            for access in queue.get(cycle, []):
                if access.write:
                    self.apb.write_nowait(access.offset, access.data, strb=access.strb,
                                          prot=access.prot)
                else:
                    self.apb.read_nowait(access.offset, prot=access.prot)

    def sample(self, cycle):
        dut = self.dut
        seen = (int(dut.m_vtx_tvalid.value), dut.m_vtx_tdata.value.to_unsigned(),
                int(dut.m_vtx_tlast.value))
        want = self.run_model.expected(cycle)
        if seen != want:
            self.mismatches.append((cycle, seen, want))
        if seen[0]:
            self.observed[cycle] = seen[1]

    # -------------------------------------------------------------------------
    # Views
    # -------------------------------------------------------------------------
    def word_of(self, head):
        """Decoded word seen on the event's word cycle, or None."""
        word = self.observed.get(head + self.stim.cfg.latency)
        return None if word is None else decode_vertex(word)

    def read_value(self, key):
        access = self.stim.placed(key)
        if access.seen is None or access.seen["done"] is None:
            return None
        return access.seen["prdata"], bool(access.seen["pslverr"])

    def read_data(self, key):
        value = self.read_value(key)
        return None if value is None else value[0]

    # -------------------------------------------------------------------------
    # End-of-run checks
    # -------------------------------------------------------------------------
    def finish(self):
        self.check_stream()
        self.check_latency()
        self.check_bus()

    def check_stream(self):
        if not self.mismatches:
            return
        self.fail(f"{len(self.mismatches)} m_vtx cycle(s) differ from the model")
        for cycle, seen, want in self.mismatches[:8]:
            self.log.error("  cycle %d: seen %s, expected %s", cycle, describe(seen),
                           describe(want))

    def check_latency(self):
        """Each word seen is matched to an aligned event by its BX and order."""
        latency = self.stim.cfg.latency
        events = [e for e in self.run_model.events if e.sent]
        unmatched = []
        for cycle, word in sorted(self.observed.items()):
            bx = decode_vertex(word)["bx"]
            found = [e for e in events if e.head < cycle <= e.head + 2 * FRAME and e.bx == bx
                     and e.head not in self.latencies]
            if not found:
                unmatched.append(cycle)
                continue
            self.latencies[found[0].head] = cycle - found[0].head
        for cycle in unmatched[:4]:
            self.fail(f"word on cycle {cycle} matches no aligned event in flight")
        for event in events:
            if event.word_cycle >= self.n_cycles:
                continue
            measured = self.latencies.get(event.head)
            if measured is None:
                self.fail(f"event {event.number} (header on cycle {event.head}) gave no word")
            elif measured != latency:
                self.fail(f"event {event.number}: latency {measured}, specified {latency}")
        register = [a for a in self.stim.accesses if not a.write and a.offset == REG_LATENCY]
        for access in register:
            if access.seen and access.seen["done"] is not None:
                self.expect(access.seen["prdata"] == latency,
                            f"LATENCY reads {access.seen['prdata']}, L_V is {latency}")
        if self.latencies:
            values = sorted(set(self.latencies.values()))
            self.log.info("latency over %d events: %s cycles", len(self.latencies),
                          ", ".join(str(v) for v in values))

    def check_bus(self):
        for text in self.bus.errors[:8]:
            self.fail(text)
        seen = self.bus.accesses
        planned = self.stim.accesses
        if len(seen) != len(planned):
            self.fail(f"{len(seen)} APB accesses on the pins, {len(planned)} issued")
        for access, observed in zip(planned, seen):
            access.seen = observed
            where = access.describe()
            if (observed["setup"], observed["write"], observed["offset"]) != \
                    (access.setup, access.write, access.offset):
                self.fail(f"{where}: pins show setup on cycle {observed['setup']}")
                continue
            if observed["done"] is None:
                self.fail(f"{where}: never completed")
                continue
            window = (access.done, access.done) if access.held is None else access.held
            if not window[0] <= observed["done"] <= window[1]:
                self.fail(f"{where}: completed on cycle {observed['done']}, expected "
                          f"{' or '.join(str(c) for c in sorted(set(window)))}")
            if observed["pslverr"] != int(access.error):
                self.fail(f"{where}: pslverr {observed['pslverr']}, model {int(access.error)}")
            if not access.write and observed["prdata"] != access.expect:
                self.fail(f"{where}: read 0x{observed['prdata']:08x}, model "
                          f"0x{access.expect:08x}")

    # -------------------------------------------------------------------------
    # Generator figure
    # -------------------------------------------------------------------------
    def vertex_share(self, heads):
        """Share of generator events whose word lies within NEAR LSB of the true vertex."""
        close = missing = total = 0
        for h in heads:
            source = self.stim.sources.get(h)
            if source is None:
                continue
            total += 1
            word = self.word_of(h)
            if word is None:
                missing += 1
            elif abs(word["z0"] - source.pv_z0) <= NEAR:
                close += 1
        share = 100.0 * close / total if total else 0.0
        line = (f"pvfind: vertex within {NEAR} LSB of the true primary: {close} of {total} "
                f"({share:.1f}%), no word: {missing}")
        print(line)
        self.log.info(line)
        return close, total, missing


async def simulate(dut, stim):
    env = PvEnv(dut, stim)
    await env.run()
    return env


# =============================================================================
# Build
# =============================================================================
def sources():
    import tqrun
    files = tqrun.read_filelist(tqrun.RTL / "tq_pvfind.f")
    files += sorted(str(p) for p in (ROOT / "dv" / "sva").glob("tq_pv*.sv"))
    return files


def run_bench(name, modules, bin_shift_value=2, testcase=None):
    import cocotb_tools.runner
    import tqrun

    # the machine is shared, so the C++ build is held to two jobs
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    extra = []
    if bin_shift_value != 2:
        extra.append(f"-DTQV_BIN_SHIFT={bin_shift_value}")
    os.environ["TQV_BIN_SHIFT"] = str(bin_shift_value)
    tqrun.run_bench(name, "tq_pvfind", sources(), modules, HERE, extra_args=extra,
                    testcase=testcase)
