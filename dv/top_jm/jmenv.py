# =============================================================================
# jmenv.py : tq_jetmet top-level environment
# =============================================================================
import dataclasses
import logging
import os
import pathlib
import sys

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, with_timeout
from cocotbext.apb import ApbBus, ApbMaster

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
for _path in (ROOT / "dv" / "model", ROOT / "dv" / "common"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

from jmmodel import JetMetModel, cases, gen, words  # noqa: E402
from jmmodel.config import (ID_VALUE, NCOUNT, REG_CONE_R, REG_COUNT,  # noqa: E402
                            REG_CTRL, REG_ERR, REG_ETA_MAX, REG_EVENT, REG_ID, REG_JET_THR,
                            REG_LATENCY, REG_ORBIT, REG_ORBIT_LEN, REG_SEED_THR, REG_STATE,
                            REG_VERSION, VERSION_VALUE)

FRAME = 48
LATENCY = 150
LATENCY_MAX = 192
OUT_BEATS = 15
CLOCK_PS = 3125
RESET_CYCLES = 5
LEAD = 10
APB_CYCLES = 3
IDLE = words.IDLE

# first setup cycle of an access placed after a slot, so a write lands on
# cycle 24 of the slot as the model's default does
DEFAULT_SETUP = 22

REGISTERS = {
    "ID": REG_ID, "LATENCY": REG_LATENCY, "CTRL": REG_CTRL, "STATE": REG_STATE,
    "EVENT": REG_EVENT, "ORBIT": REG_ORBIT, "ERR": REG_ERR, "VERSION": REG_VERSION,
    "SEED_THR": REG_SEED_THR, "CONE_R": REG_CONE_R, "JET_THR": REG_JET_THR,
    "ETA_MAX": REG_ETA_MAX, "ORBIT_LEN": REG_ORBIT_LEN,
}
for _index in range(NCOUNT):
    REGISTERS[f"COUNT{_index}"] = REG_COUNT + 4 * _index
NAMES = {offset: name for name, offset in REGISTERS.items()}
CONSTANT = {REG_ID: ID_VALUE, REG_LATENCY: LATENCY, REG_VERSION: VERSION_VALUE}
STATUS = [f"COUNT{i}" for i in range(NCOUNT)] + ["ERR", "STATE", "EVENT", "ORBIT"]


def sizes():
    """Capacities the bench was built with, from the runner's environment."""
    return (int(os.environ.get("TQJ_NRANK", 18)), int(os.environ.get("TQJ_NJET", 12)))


def offset_of(register):
    return register if isinstance(register, int) else REGISTERS[register]


def register_name(offset):
    return NAMES.get(offset & 0xFFC, f"offset 0x{offset:03x}")


# =============================================================================
# Stimulus and prediction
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
    done: tuple = None
    error: bool = False
    expect: int = None
    seen: dict = None

    def describe(self):
        if self.write:
            return (f"write of 0x{self.data:08x} to {register_name(self.offset)} "
                    f"(strobes {self.strb:x}), setup on cycle {self.setup}")
        return f"read of {register_name(self.offset)}, setup on cycle {self.setup}"


class Stimulus:
    """Input slots, APB accesses and resets on absolute cycles, with the model's answer.

    Every call is passed to the model at once, so calls come in time order as
    the model asks: an access or reset placed after a slot lies in that slot's
    window. Cycle 0 is the first cycle after the initial reset.
    """

    def __init__(self, nrank=None, njet=None, lead=LEAD, boot=True):
        default = sizes()
        self.nrank = default[0] if nrank is None else nrank
        self.njet = default[1] if njet is None else njet
        self.model = JetMetModel(self.nrank, self.njet)
        self.lead = lead
        self.heads = []
        self.slots = {}
        self.outputs = {}
        self.accesses = []
        self.aresets = []
        self.presets = []
        self.bus_free = 1
        if boot:
            self.read("ID", key="boot.ID")
            self.read("LATENCY", key="boot.LATENCY")

    # -------------------------------------------------------------------------
    # Slots
    # -------------------------------------------------------------------------
    @property
    def last_head(self):
        return self.heads[-1] if self.heads else None

    def next_head(self):
        if not self.heads:
            return max(self.lead, self.bus_free)
        return self.heads[-1] + FRAME

    def slot(self, slot, head=None, drive=True):
        """Passes one slot; returns its head cycle."""
        h = self.next_head() if head is None else int(head)
        if self.heads and h < self.heads[-1] + FRAME:
            raise ValueError(f"slot on cycle {h} overlaps the slot on {self.heads[-1]}")
        self.outputs[h] = self.model.slot(slot, cycle=h)
        self.heads.append(h)
        if drive:
            self.slots[h] = slot
        return h

    def frames(self, cand_lists, bx0=0, orbit_len=594, flags=0, start_pos=0):
        """Well-formed frames with the counters' headers; returns their heads."""
        return [self.slot(s) for s in gen.frame_sequence(cand_lists, bx0, orbit_len, flags,
                                                         start_pos)]

    def counted(self, cand_lists, flags=0):
        """Well-formed frames whose headers follow the block's own counters."""
        heads = []
        for cands in cand_lists:
            fields = self.model.next_header()
            if fields is None:
                raise ValueError("the block is not aligned, the counters give no header")
            heads.append(self.slot(words.frame_from_candidates(fields[0], fields[1], cands,
                                                               flags)))
        return heads

    def idle(self, count=1):
        return [self.slot(words.Slot.idle()) for _ in range(count)]

    def flush(self, count=cases.FLUSH):
        return [self.slot(s) for s in cases.flush_slots(self.model, count)]

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------
    def areset(self, first, length=1):
        self.model.datapath_reset(cycle=first, length=length)
        self.aresets.append((first, first + length - 1))

    def preset(self, first, length=1):
        self.model.register_reset(cycle=first, length=length)
        self.presets.append((first, first + length - 1))

    def both(self, first, length=1):
        self.model.both_reset(cycle=first, length=length)
        self.aresets.append((first, first + length - 1))
        self.presets.append((first, first + length - 1))

    def in_preset(self, cycle):
        return any(first <= cycle <= last for first, last in self.presets)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def _setup(self, setup, at, lag, later):
        """Setup cycle from an exact setup, a cycle lag after it, or the default."""
        if at is not None:
            setup = at - lag
        if setup is None:
            base = self.bus_free if not self.heads else self.heads[-1] + DEFAULT_SETUP
            return max(base, self.bus_free)
        if setup < self.bus_free:
            if not later:
                raise ValueError(f"APB setup on cycle {setup} while the bus is busy until "
                                 f"{self.bus_free - 1}")
            setup = self.bus_free
        return setup

    def write(self, register, data, strb=0xF, setup=None, done=None, key=None, prot=0,
              later=False):
        """Write completing on done (or with setup on setup); returns the Access."""
        offset = offset_of(register)
        s = self._setup(setup, done, 2, later)
        if any(self.in_preset(c) for c in range(s, s + 3)):
            raise ValueError(f"write with setup on cycle {s} overlaps presetn")
        error = self.model.apb_write(offset, data, strb, cycle=s + 2)
        access = Access(s, True, offset, int(data) & 0xFFFFFFFF, strb, prot, key, (s + 2, s + 2),
                        error)
        self.accesses.append(access)
        self.bus_free = s + 3
        return access

    def read(self, register, setup=None, first=None, key=None, prot=0, later=False):
        """Read whose access phase starts on first (or with setup on setup)."""
        offset = offset_of(register)
        s = self._setup(setup, first, 1, later)
        held = [c for c in (s + 1, s + 2) if self.in_preset(c)]
        if held:
            # held in its access phase, so it completes after presetn rises
            # on one of two cycles; only a constant register is read this way
            if offset & 0xFFC not in CONSTANT:
                raise ValueError(f"read of {register_name(offset)} held by presetn")
            last = held[-1]
            while self.in_preset(last + 1):
                last += 1
            access = Access(s, False, offset, prot=prot, key=key, done=(last + 1, last + 2),
                            expect=CONSTANT[offset & 0xFFC])
            self.bus_free = last + 3
        else:
            data, error = self.model.apb_read(offset, cycle=s + 1)
            access = Access(s, False, offset, prot=prot, key=key, done=(s + 2, s + 2),
                            error=error, expect=data)
            self.bus_free = s + 3
        self.accesses.append(access)
        return access

    def status_reads(self, key="end", setup=None):
        """Reads of every counter, ERR, STATE, EVENT and ORBIT, back to back."""
        if setup is None and self.heads:
            setup = max(self.bus_free, self.heads[-1] + 1)
        out = []
        for name in STATUS:
            out.append(self.read(name, setup=setup, key=f"{key}.{name}", later=True))
            setup = self.bus_free
        return out

    def placed(self, key):
        for access in self.accesses:
            if access.key == key:
                return access
        raise KeyError(key)

    # -------------------------------------------------------------------------
    # Run length and expected pins
    # -------------------------------------------------------------------------
    def n_cycles(self):
        ends = [0]
        if self.heads:
            ends.append(self.heads[-1] + FRAME)
        ends += [a.done[1] + 2 for a in self.accesses]
        ends += [last + 2 for _, last in self.aresets + self.presets]
        return max(ends)

    def input_beats(self):
        beats = {}
        for h, slot in self.slots.items():
            for b in range(FRAME):
                beats[h + b] = [slot.streams[s][b] for s in range(3)]
        return beats

    def low_cycles(self, windows):
        cycles = set()
        for first, last in windows:
            cycles.update(range(first, last + 1))
        return cycles


# =============================================================================
# Pins
# =============================================================================
class Signals:
    """Handles of one interface by prefix."""

    def __init__(self, dut, prefix):
        self.dut = dut
        self.prefix = prefix

    def __getattr__(self, name):
        return getattr(self.dut, self.prefix + name)


class ApbPins:
    """Every APB access as the pins show it, and the pin rules of each cycle."""

    def __init__(self, dut, prefix="", presetn=None):
        self.pins = Signals(dut, prefix)
        self.presetn = presetn if presetn is not None else dut.presetn
        self.accesses = []
        self.errors = []
        self.open = None

    def sample(self, cycle):
        pins = self.pins
        psel = int(pins.psel.value)
        penable = int(pins.penable.value)
        pready = int(pins.pready.value)
        pslverr = int(pins.pslverr.value)
        prdata = pins.prdata.value.to_unsigned()
        presetn = int(self.presetn.value)

        if psel and not penable:
            self.open = {"setup": cycle, "write": bool(int(pins.pwrite.value)),
                         "offset": pins.paddr.value.to_unsigned(), "done": None,
                         "pslverr": None, "prdata": None}
            self.accesses.append(self.open)
        completing = bool(psel and penable and pready and self.open is not None)
        read_done = completing and not self.open["write"]
        if completing:
            self.open["done"] = cycle
            self.open["pslverr"] = pslverr
            self.open["prdata"] = prdata
            self.open = None

        if not presetn and pready:
            self.errors.append(f"cycle {cycle}: pready high with presetn low")
        if pslverr and not (psel and penable and pready):
            self.errors.append(f"cycle {cycle}: pslverr high outside a completing cycle")
        if prdata and not read_done:
            self.errors.append(f"cycle {cycle}: prdata 0x{prdata:08x} outside a read completion")


def apb_master(dut, prefix=""):
    # pslverr stays off the master's bus: the environment predicts and checks
    # it per access, and the master would stop on a refused write
    bus = ApbBus.from_prefix(dut, prefix.rstrip("_") or None,
                             optional_signals=["penable", "pstrb", "pprot"])
    master = ApbMaster(bus, dut.clk, timeout_max=64)
    master.log.setLevel(logging.WARNING)
    return master


def describe_beat(beat):
    valid, data, last, user = beat
    return f"tvalid {valid} tuser {user} tlast {last} tdata 0x{data:016x}"


# =============================================================================
# Environment
# =============================================================================
class JetMetEnv:
    """One stimulus through the block, compared cycle by cycle with the model."""

    def __init__(self, dut, stim, prefix="", drive=True):
        self.dut = dut
        self.log = dut._log
        self.stim = stim
        self.prefix = prefix
        self.drive = drive
        self.n_cycles = stim.n_cycles()
        self.failures = []
        self.mismatches = []
        self.observed = {}
        self.latencies = []
        self.headers = []

        pins = Signals(dut, prefix)
        self.out = (pins.m_jet_tvalid, pins.m_jet_tdata, pins.m_jet_tlast, pins.m_jet_tuser)
        self.inputs = []
        if drive:
            for s in range(3):
                self.inputs.append(tuple(getattr(pins, f"s_pf{s}_{name}")
                                         for name in ("tvalid", "tdata", "tlast", "tuser")))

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
        """Clock, initial reset and the whole stimulus, then the checks."""
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False)
        self.apb = apb_master(dut, self.prefix)
        self._idle_inputs()
        dut.aresetn.value = 0
        dut.presetn.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        await with_timeout(self.cycles(), (self.n_cycles + 64) * CLOCK_PS, "ps")
        for _ in range(4):
            await RisingEdge(dut.clk)
        self.finish()

    async def follow(self, offset):
        """The per-cycle loop for a block driven by others, from clock edge offset + 1."""
        self.apb = apb_master(self.dut, self.prefix)
        for _ in range(offset):
            await RisingEdge(self.dut.clk)
        await self.cycles()
        self.finish()

    def _idle_inputs(self):
        for signals in self.inputs:
            for signal in signals:
                signal.value = 0
        self.input_state = [IDLE] * len(self.inputs)

    async def cycles(self):
        dut = self.dut
        stim = self.stim
        beats = stim.input_beats() if self.drive else {}
        areset = stim.low_cycles(stim.aresets)
        preset = stim.low_cycles(stim.presets)
        queue = {}
        for access in stim.accesses:
            queue.setdefault(access.setup - 1, []).append(access)
        self.bus = ApbPins(dut, self.prefix)
        resets = (None, None)

        for cycle in range(self.n_cycles):
            await RisingEdge(dut.clk)

            # inputs of this cycle
            if self.drive:
                wanted = (0 if cycle in areset else 1, 0 if cycle in preset else 1)
                if wanted != resets:
                    dut.aresetn.value, dut.presetn.value = wanted
                    resets = wanted
                row = beats.get(cycle, (IDLE, IDLE, IDLE))
                for s, beat in enumerate(row):
                    if beat != self.input_state[s]:
                        for signal, value in zip(self.inputs[s], beat):
                            signal.value = int(value)
                        self.input_state[s] = beat

            await ReadOnly()
            self.sample(cycle)
            self.bus.sample(cycle)
            for access in queue.get(cycle, []):
                self.send(access)

    def send(self, access):
        if access.write:
            self.apb.write_nowait(access.offset, access.data, strb=access.strb, prot=access.prot)
        else:
            self.apb.read_nowait(access.offset, prot=access.prot)

    def sample(self, cycle):
        valid, data, last, user = self.out
        seen = (int(valid.value), data.value.to_unsigned(), int(last.value), int(user.value))
        want = tuple(self.stim.model.m_jet(cycle))
        if seen != want:
            self.mismatches.append((cycle, seen, want))
        if seen[0] or seen[1] or seen[2] or seen[3]:
            self.observed[cycle] = seen
        if seen[0] and seen[3]:
            self.headers.append(cycle)

    # -------------------------------------------------------------------------
    # Views
    # -------------------------------------------------------------------------
    def frame_at(self, cycle):
        """The 15 words of a whole frame whose header is on cycle, or None."""
        out = []
        for b in range(OUT_BEATS):
            beat = self.observed.get(cycle + b)
            if beat is None or not beat[0] or beat[3] != (b == 0) or beat[2] != (b == 14):
                return None
            out.append(beat[1])
        return out

    def words_of(self, head):
        """Observed output words of the event whose input header was on head."""
        return self.frame_at(head + LATENCY)

    def read_value(self, key):
        access = self.stim.placed(key)
        if access.seen is None or access.seen["done"] is None:
            return None
        return access.seen["prdata"], bool(access.seen["pslverr"])

    # -------------------------------------------------------------------------
    # End-of-run checks
    # -------------------------------------------------------------------------
    def finish(self):
        self.check_stream()
        self.check_frames()
        self.check_bus()
        latency = [a for a in self.stim.accesses if not a.write and a.offset == REG_LATENCY]
        for access in latency:
            if access.seen and access.seen["done"] is not None:
                for value in set(self.latencies):
                    self.expect(value == access.seen["prdata"],
                                f"measured latency {value}, LATENCY register reads "
                                f"{access.seen['prdata']}")
        if self.latencies:
            self.log.info("latency over %d events: %s cycles", len(self.latencies),
                          ", ".join(str(v) for v in sorted(set(self.latencies))))

    def check_stream(self):
        if not self.mismatches:
            return
        self.fail(f"{len(self.mismatches)} m_jet cycle(s) differ from the model")
        for cycle, seen, want in self.mismatches[:8]:
            self.log.error("  cycle %d: seen %s, expected %s", cycle, describe_beat(seen),
                           describe_beat(want))

    def check_frames(self):
        """Latency and exactly one frame per aligned event, from the headers seen."""
        model = self.stim.model
        events = [(e["head"], e["event"], f) for e, f in zip(model.events, model.frames)]
        matched = set()
        for cycle in self.headers:
            number = self.observed[cycle][1] >> 32
            found = [(head, frame) for head, event, frame in events
                     if event == number and head < cycle <= head + LATENCY_MAX]
            if not found:
                self.fail(f"output header on cycle {cycle} (event {number}) belongs to no "
                          f"aligned input event")
                continue
            head, frame = found[-1]
            if head in matched:
                self.fail(f"second output header on cycle {cycle} for the event with input "
                          f"header on cycle {head}")
            matched.add(head)
            latency = cycle - head
            self.latencies.append(latency)
            if latency != LATENCY:
                self.fail(f"event {number}: input header on cycle {head}, output header on "
                          f"cycle {cycle}, latency {latency}")
        for head, event, frame in events:
            if frame["cycle"] + OUT_BEATS > self.n_cycles:
                continue
            cut = frame["cut"] is not None and frame["cut"] <= frame["cycle"]
            if not cut and head not in matched:
                self.fail(f"aligned event {event} with input header on cycle {head} gave no "
                          f"output frame")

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
                self.fail(f"{where}: pins show setup on cycle {observed['setup']} of a "
                          f"{'write' if observed['write'] else 'read'} at "
                          f"0x{observed['offset']:03x}")
                continue
            if observed["done"] is None:
                self.fail(f"{where}: never completed")
                continue
            first, last = access.done
            if not first <= observed["done"] <= last:
                self.fail(f"{where}: completed on cycle {observed['done']}, expected {first}"
                          + (f" or {last}" if last != first else ""))
            if observed["pslverr"] != int(access.error):
                self.fail(f"{where}: pslverr {observed['pslverr']}, model "
                          f"{int(access.error)}")
            if not access.write and observed["prdata"] != access.expect:
                self.fail(f"{where}: read 0x{observed['prdata']:08x}, model "
                          f"0x{access.expect:08x}")


# =============================================================================
# Directed cases of the model package
# =============================================================================
def case_stimulus(case, stim):
    """Applies a case's steps to a Stimulus; returns the heads of its slots and its writes."""
    heads = []
    writes = []

    def at(rel):
        base = stim.last_head
        return None if rel is None or base is None else base + rel

    for step in case.steps:
        kind = step[0]
        if kind == "slot":
            heads.append(stim.slot(step[1]))
        elif kind == "write":
            _, offset, data, strb, rel = step
            when = at(rel)
            writes.append(stim.write(offset, data, strb, done=when, later=True))
        elif kind == "read":
            _, key, offset, rel = step
            stim.read(offset, first=at(rel), key=f"case.{key}", later=True)
        elif kind in ("areset", "preset", "both"):
            rel = 47 if step[1] is None else step[1]
            first = stim.last_head + rel if stim.heads else rel
            {"areset": stim.areset, "preset": stim.preset, "both": stim.both}[kind](first,
                                                                                    step[2])
        else:
            raise ValueError(kind)
    stim.flush()
    stim.status_reads("flush")
    return heads, writes


def case_run(case, heads, writes, stim, env=None):
    """A CaseRun from the pins (env given) or from the model's prediction."""
    keys = [a.key for a in stim.accesses if a.key and a.key.startswith("case.")]
    if env is None:
        outputs = [stim.outputs[h] for h in heads]
        frames = {f["cycle"]: f for f in stim.model.frames}
        delivered = [frames[h + LATENCY]["words"] for h in heads
                     if h + LATENCY in frames and frames[h + LATENCY]["cut"] is None]
        counters = [stim.placed(f"flush.COUNT{i}").expect for i in range(NCOUNT)]
        reads = {key.split(".", 1)[1]: (stim.placed(key).expect, stim.placed(key).error)
                 for key in keys}
        reads["pslverr"] = [w.error for w in writes]
    else:
        outputs = [env.words_of(h) for h in heads]
        delivered = [w for w in (env.words_of(h) for h in heads) if w is not None]
        counters = [env.read_value(f"flush.COUNT{i}") for i in range(NCOUNT)]
        counters = [None if c is None else c[0] for c in counters]
        reads = {key.split(".", 1)[1]: env.read_value(key) for key in keys}
        reads["pslverr"] = [None if w.seen is None else bool(w.seen["pslverr"]) for w in writes]
    return cases.CaseRun(outputs, delivered, counters, reads, None)


# =============================================================================
# Output invariants of the design specification
# =============================================================================
def contributing(slot, cfg, nrank):
    """(pt, eta, phi) of the contributing candidates of a well-formed slot."""
    out = []
    for index, word in enumerate(slot.candidates()):
        if index % 18 >= nrank:
            continue
        cand = words.decode_cand(word)
        if cand["pt"] and cand["weight"] and abs(cand["eta"]) <= cfg.eta_max:
            out.append((cand["pt"], cand["eta"], cand["phi"]))
    return out


def frame_invariants(out, slot, cfg, nrank, njet):
    """Rules every output frame of a well-formed input keeps, as text for each broken one."""
    errors = []
    cands = contributing(slot, cfg, nrank)
    jets = cases.jets(out)
    present = [j for j in jets if j is not None]
    if jets[:len(present)] != present:
        errors.append("a null jet word before a jet")
    if len(present) > njet:
        errors.append(f"{len(present)} jets from a build with {njet}")
    pts = [j[0] for j in present]
    if pts != sorted(pts, reverse=True):
        errors.append(f"jet pT not in non-increasing order: {pts}")
    if sum(j[3] for j in present) > len(cands):
        errors.append(f"{sum(j[3] for j in present)} constituents from {len(cands)} "
                      f"contributing candidates")
    seeds = {}
    for pt, eta, phi in cands:
        seeds.setdefault((eta, phi), []).append(pt)
    for pt, eta, phi, nconst in present:
        if pt < cfg.jet_thr:
            errors.append(f"jet of pT {pt} below JET_THR {cfg.jet_thr} sent")
        if nconst < 1 or not any(cfg.seed_thr <= seed <= pt for seed in seeds.get((eta, phi), [])):
            errors.append(f"jet at eta {eta} phi {phi} pT {pt} has no seed there")
    met = cases.missing(out)
    total = sum(pt for pt, _, _ in cands)
    if met["sumet"] != min(total, 65535):
        errors.append(f"sumET {met['sumet']}, plain sum {total}")
    if met["spare"]:
        errors.append("missing-energy spare bits set")
    return errors


def check_invariants(env, heads):
    """Invariants of every whole frame of the listed input slots."""
    stim = env.stim
    by_head = {e["head"]: e for e in stim.model.events}
    checked = 0
    for h in heads:
        out = env.words_of(h)
        if out is None or h not in by_head:
            continue
        for text in frame_invariants(out, stim.slots[h], by_head[h]["cfg"], stim.nrank,
                                     stim.njet):
            env.fail(f"event with input header on cycle {h}: {text}")
        checked += 1
    return checked
