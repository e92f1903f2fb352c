# =============================================================================
# topenv.py : top-level environment shared by the top-level test modules
# =============================================================================
import dataclasses
import os
import pathlib
import re
import sys

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, with_timeout

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "common"))

from tqmodel import FULL, Config, EventSpec, Model, Sizes, build_trace, obj, words  # noqa: E402

import drivers  # noqa: E402
import scoreboard as sb  # noqa: E402
from monitor import StatusMonitor, StreamMonitor  # noqa: E402

FRAME = 48
LATENCY = 133
LEAD = 10
CAPACITY = FULL.capacity
STATUS_SCALARS = ("drop_trk", "drop_had", "drop_em", "drop_mu", "out_trunc", "vtx_missing",
                  "vtx_late", "vtx_unmatched", "vtx_dup", "out_of_sector")

STATUS_COUNTERS = (("drop_trk", None), ("drop_had", None), ("drop_em", None),
                   ("drop_mu", None), ("out_trunc", None), ("vtx_missing", None),
                   ("vtx_late", None), ("vtx_unmatched", None), ("vtx_dup", None),
                   ("out_of_sector", None)) + \
    tuple(("align_err", port) for port in range(8)) + \
    tuple(("proto_err", port) for port in range(8))


# =============================================================================
# Register map
# =============================================================================
# name: (offset, access, ((config field, lsb, width, signed), ...))
REGISTERS = {
    "ID":         (0x000, "RO",  ()),
    "LATENCY":    (0x004, "RO",  ()),
    "CTRL":       (0x008, "RW",  ()),
    "REF_PORT":   (0x00C, "RW",  (("ref_port", 0, 3, False),)),
    "STATE":      (0x010, "RO",  ()),
    "EVENT":      (0x014, "RO",  ()),
    "ORBIT":      (0x018, "RO",  ()),
    "ERR":        (0x01C, "W1C", ()),
    "PHI_CTR":    (0x100, "ST",  (("phi_ctr", 0, 11, True),)),
    "CONE_LINK":  (0x104, "ST",  (("r_had", 0, 7, False), ("r_em", 8, 7, False),
                                  ("r_mu", 16, 7, False))),
    "CONE_PUPPI": (0x108, "ST",  (("r_pmin", 0, 7, False), ("r_pmax", 8, 7, False))),
    "Z0_WIN":     (0x10C, "ST",  (("z0_win", 0, 10, False),)),
    "Z0_DEF":     (0x110, "ST",  (("z0_def", 0, 10, True),)),
    "EM_THR":     (0x114, "ST",  (("em_thr", 0, 14, False),)),
    "ETA_FWD":    (0x118, "ST",  (("eta_fwd", 0, 11, False),)),
    "C_MED":      (0x11C, "ST",  (("c_med", 0, 12, True),)),
    "C_IRMS":     (0x120, "ST",  (("c_irms", 0, 8, False),)),
    "C_PTCUT":    (0x124, "ST",  (("c_ptcut", 0, 14, False),)),
    "F_MED":      (0x128, "ST",  (("f_med", 0, 12, True),)),
    "F_IRMS":     (0x12C, "ST",  (("f_irms", 0, 8, False),)),
    "F_PTCUT":    (0x130, "ST",  (("f_ptcut", 0, 14, False),)),
    "ORBIT_LEN":  (0x134, "ST",  (("orbit_len", 0, 10, False),)),
}
for _index in range(16):
    REGISTERS[f"RES{_index}"] = (0x140 + 4 * _index, "ST", ((f"res.{_index}", 0, 12, False),))
for _index in range(17):
    REGISTERS[f"CDF{_index}"] = (0x180 + 4 * _index, "ST", ((f"cdf.{_index}", 0, 8, False),))
for _index in range(26):
    REGISTERS[f"COUNT{_index}"] = (0x200 + 4 * _index, "W1C", ())
BY_OFFSET = {offset: (name, access, fields) for name, (offset, access, fields) in REGISTERS.items()}
STAGED = [name for name, (_, access, _) in REGISTERS.items() if access == "ST"]

ID_VALUE = 0x54515046
CTRL_COMMIT = 0x1
CTRL_RESYNC = 0x2
CTRL_CLEAR = 0x4
APB_CYCLES = 3


def offset_of(register):
    return register if isinstance(register, int) else REGISTERS[register][0]


def _config_value(cfg, name):
    if "." in name:
        table, index = name.split(".")
        return getattr(cfg, table)[int(index)]
    return getattr(cfg, name)


def register_word(cfg, name):
    """Register word that holds the fields of cfg."""
    word = 0
    for field, lsb, width, _ in REGISTERS[name][2]:
        word |= words.put(_config_value(cfg, field), lsb, width)
    return word


def word_fields(name, word):
    """Config fields of a register word."""
    out = {}
    for field, lsb, width, signed in REGISTERS[name][2]:
        out[field] = words.sfield(word, lsb, width) if signed else words.field(word, lsb, width)
    return out


def merge_bytes(old, new, strb):
    mask = 0
    for lane in range(4):
        if (strb >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return (old & ~mask) | (new & mask)


def field_mask(name):
    mask = 0
    for _, lsb, width, _ in REGISTERS[name][2]:
        mask |= ((1 << width) - 1) << lsb
    return mask


# -----------------------------------------------------------------------------
# Register accesses
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class Access:
    cycle: int
    offset: int
    write: bool = False
    data: int = 0
    strb: int = 0xF
    setup: int = None
    done: int = None
    held: tuple = None
    error: bool = False
    expect: object = None
    seen: object = None
    note: str = ""

    def describe(self):
        name = BY_OFFSET.get(self.offset & ~3, ("offset 0x%03x" % self.offset,))[0]
        if self.write:
            return f"write of 0x{self.data:08x} to {name} (strobes {self.strb:x})"
        return f"read of {name}"


def apb_write(cycle, register, data, strb=0xF, note=""):
    """Write whose setup phase is on trace cycle `cycle`, or after the access before it."""
    return Access(cycle, offset_of(register), True, int(data) & 0xFFFFFFFF, strb, note=note)


def apb_read(cycle, register, note=""):
    return Access(cycle, offset_of(register), note=note)


def config_writes(cycle, cfg, base=None):
    """Writes of every register whose word differs between base and cfg, back to back."""
    base = base or Config()
    out = []
    for name in ["REF_PORT"] + STAGED:
        word = register_word(cfg, name)
        if word != register_word(base, name):
            out.append(apb_write(cycle + APB_CYCLES * len(out), name, word))
    return out


def status_reads(cycle):
    """Reads of every status counter and of ERR, back to back."""
    out = [apb_read(cycle + APB_CYCLES * index, f"COUNT{index}") for index in range(26)]
    out.append(apb_read(cycle + APB_CYCLES * 26, "ERR"))
    return out


def windows(pairs):
    cycles = set()
    for first, last in pairs:
        cycles.update(range(first, last + 1))
    return cycles


class RegisterPlan:
    """Bus timing, refusals, model writes and read data of an access list.

    Every access takes its setup cycle, one wait state and a completing
    cycle, and the master starts the next queued access on the cycle after
    a completion. A write takes effect at the end of its completing cycle c,
    which is the model's write cycle c - 1 (a model write joins a snapshot
    on a later header cycle, the design's on a later ing_hdr cycle).
    """

    def __init__(self, accesses, trace):
        self.trace = trace
        self.accesses = sorted(accesses, key=lambda a: a.cycle)
        self.presets = windows(getattr(trace, "presets", []))
        self.writes = []
        self.resyncs = []
        self.clears = []
        self._timing()
        self._registers()

    def _timing(self):
        free = 0
        for access in self.accesses:
            access.setup = max(access.cycle, free)
            low = [c for c in (access.setup + 1, access.setup + 2) if c in self.presets]
            if not low:
                access.done = access.setup + 2
                free = access.done + 1
                continue

            # An access held by presetn completes after presetn rises, on a
            # cycle that the register rules leave open, so only reads of
            # constant registers may be held.
            last = low[-1]
            while last + 1 in self.presets:
                last += 1
            if access.write or access.offset & ~3 not in (0x000, 0x004):
                raise ValueError(f"{access.describe()} on cycle {access.setup} is held by "
                                 f"presetn; only ID and LATENCY reads may be")
            access.held = (last + 1, last + 2)
            free = last + 3

    def model_trace(self):
        return dataclasses.replace(self.trace, resets=list(self.trace.resets) + self.resyncs)

    def _snapshot_cycles(self):
        events = Model(Config())._control(self.model_trace(), self.writes)[0]
        return {event["head"] + 1 for event in events if event["orbit"]}

    def _registers(self):
        defaults = Config()
        staging = {name: register_word(defaults, name) for name in STAGED}
        ref_port = 0
        commit = 0
        reads = {}
        writes = {}
        for access in self.accesses:
            if access.write:
                writes[access.done] = access
            else:
                reads.setdefault(access.setup + 1, []).append(access)
        snapshots = self._snapshot_cycles()
        last = max([a.done or a.held[1] for a in self.accesses], default=0)
        for cycle in range(max(last, self.trace.n_cycles) + 1):
            # reads return the value held on the first access cycle
            for access in reads.get(cycle, []):
                access.state = (dict(staging), commit, ref_port)

            # the snapshot decision uses COMMIT from before this cycle
            after = 0 if cycle in snapshots and commit else commit

            access = writes.get(cycle)
            if access is not None:
                after, ref_port = self._write(access, cycle, staging, commit, after, ref_port)
                if not access.error:
                    snapshots = self._snapshot_cycles()

            if cycle in self.presets:
                staging = {name: register_word(defaults, name) for name in STAGED}
                ref_port = 0
                after = 0
            commit = after

    def _write(self, access, cycle, staging, commit, after, ref_port):
        offset = access.offset & ~3
        entry = BY_OFFSET.get(offset)
        if entry is None:
            access.error = True
            return after, ref_port
        name, kind, _ = entry
        if kind == "RO" or (kind == "ST" and commit):
            access.error = True
            return after, ref_port

        # configuration items
        if kind == "ST":
            word = merge_bytes(staging[name], access.data, access.strb) & field_mask(name)
            fields = word_fields(name, word)
            trial = Config()
            for other in STAGED:
                for key, value in word_fields(other, staging[other]).items():
                    _set_field(trial, key, value)
            for key, value in fields.items():
                _set_field(trial, key, value)
            if name in ("CONE_LINK", "CONE_PUPPI", "ORBIT_LEN") and trial.cone_violations():
                access.error = True
                return after, ref_port
            staging[name] = word
            self.writes.append((cycle - 1, fields, False))
            return after, ref_port
        if name == "REF_PORT":
            word = merge_bytes(ref_port, access.data, access.strb) & 0x7
            self.writes.append((cycle - 1, {"ref_port": word}, False))
            return after, word

        # commands and clears act on byte 0 only
        byte0 = access.data & 0xFF if access.strb & 1 else None
        if name == "CTRL" and byte0 is not None:
            after = byte0 & CTRL_COMMIT
            self.writes.append((cycle - 1, {"commit": after}, False))
            if byte0 & CTRL_RESYNC:
                self.resyncs.append((cycle + 1, cycle + 1))
            if byte0 & CTRL_CLEAR:
                self.clears.append((cycle, set(range(26)), set(range(26))))
        elif name == "ERR":
            bits = merge_bytes(0, access.data, access.strb)
            self.clears.append((cycle, set(), {i for i in range(26) if (bits >> i) & 1}))
        elif name.startswith("COUNT") and byte0 is not None and byte0 & 1:
            self.clears.append((cycle, {int(name[5:])}, set()))
        return after, ref_port

    # -------------------------------------------------------------------------
    # Read data, once the model has run
    # -------------------------------------------------------------------------
    def expect_reads(self, result, model_trace):
        resets = windows(model_trace.resets)
        for access in self.accesses:
            if access.write:
                continue
            cycle = access.setup + 1
            offset = access.offset & ~3
            entry = BY_OFFSET.get(offset)
            if entry is None:
                access.error = True
                access.expect = 0
                continue
            name, kind, _ = entry
            staging, commit, ref_port = access.state
            if name == "ID":
                access.expect = ID_VALUE
            elif name == "LATENCY":
                access.expect = LATENCY
            elif name == "CTRL":
                access.expect = commit
            elif name == "REF_PORT":
                access.expect = ref_port
            elif kind == "ST":
                access.expect = staging[name]
            elif name.startswith("COUNT"):
                access.expect = self.counter(result, int(name[5:]), cycle) & 0xFFFFFFFF
            elif name == "ERR":
                access.expect = sum(1 << i for i in range(26) if self.err_bit(result, i, cycle))
            else:
                access.expect = self.frame_state(result, name, cycle, resets)

    def _start(self, result, index, cycle, of_err):
        """First cycle whose increments still count at `cycle`."""
        start = max([c + 1 for c in result.clears if c < cycle], default=0)
        for when, counters, bits in self.clears:
            if when < cycle and index in (bits if of_err else counters):
                start = max(start, when)
        return start

    def counter(self, result, index, cycle):
        name, port = STATUS_COUNTERS[index]
        start = self._start(result, index, cycle, False)
        return sum(amount for when, counter, where, amount in result.increments
                   if counter == name and where == port and start <= when < cycle)

    def err_bit(self, result, index, cycle):
        name, port = STATUS_COUNTERS[index]
        start = self._start(result, index, cycle, True)
        return any(amount for when, counter, where, amount in result.increments
                   if counter == name and where == port and start <= when < cycle)

    @staticmethod
    def frame_state(result, name, cycle, resets):
        """STATE, EVENT or ORBIT on `cycle`, or None where the rules leave it open.

        The registers follow the newest event from its ing_hdr cycle, so a
        read on the header, ing_hdr or following cycle is not compared.
        """
        if any(event["head"] <= cycle <= event["head"] + 2 for event in result.events):
            return None
        newest = None
        for event in result.events:
            if event["head"] + 1 < cycle:
                newest = event
        epoch = newest["epoch"] if newest else 0
        cleared = newest is None or any(newest["head"] < r < cycle for r in resets)
        if name == "STATE":
            return epoch | (0 if cleared else 2)
        if cleared:
            return 0
        if name == "EVENT":
            return newest["number"]
        segment = [e for e in result.events if e["segment"] == newest["segment"]
                   and e["head"] <= newest["head"]]
        return sum(e["orbit"] for e in segment) - 1


def _set_field(cfg, name, value):
    if "." in name:
        table, index = name.split(".")
        getattr(cfg, table)[int(index)] = value
    else:
        setattr(cfg, name, value)


# =============================================================================
# Environment
# =============================================================================
class TopEnv:
    """One trace through the block, compared beat by beat with the model.

    sizes are the region capacities the block was built with. With probes
    False the status strobes inside the top level are not read, for a
    netlist that no longer has them.
    """

    def __init__(self, dut, trace, cfg=None, accesses=(), sizes=FULL, probes=True):
        self.dut = dut
        self.log = dut._log
        self.cfg = cfg or Config()
        self.sizes = sizes
        self.probes = probes
        if getattr(trace, "writes", None):
            raise ValueError("configuration reaches the block as register accesses, "
                             "not as model writes")

        # The block leaves the initial reset on the register defaults, so a
        # configuration other than the defaults is written and committed
        # before the first orbit start.
        self.boot = config_writes(1, self.cfg)
        if self.boot:
            self.boot.append(apb_write(1 + APB_CYCLES * len(self.boot), "CTRL", CTRL_COMMIT))
        self.link_trace = trace
        self.predict([apb_read(0, "ID")] + self.boot + list(accesses) +
                     list(getattr(trace, "apb", [])))
        if self.boot and trace.event_cycles and self.boot[-1].done > trace.event_cycles[0]:
            raise ValueError(f"configuration writes end on cycle {self.boot[-1].done}, after "
                             f"the first header on cycle {trace.event_cycles[0]}")
        self.failures = []
        self.latencies = []

    def predict(self, accesses):
        # the run covers every access, so status read after the last frame is modelled too
        self.plan = RegisterPlan(accesses, self.link_trace)
        end = max((a.done or a.held[1]) + 1 for a in self.plan.accesses)
        if end > self.link_trace.n_cycles:
            self.link_trace.n_cycles = end
            self.plan = RegisterPlan(accesses, self.link_trace)
        self.trace = self.plan.model_trace()
        self.result = Model(Config(), mode="bit", sizes=self.sizes).run(
            self.trace, writes=self.plan.writes)
        self.plan.expect_reads(self.result, self.trace)

    def fail(self, text):
        self.failures.append(text)
        self.log.error(text)

    async def run(self, apb_after=()):
        dut = self.dut
        if apb_after:
            self.predict(self.plan.accesses + [apb_read(cycle + 1, "ID") for cycle in apb_after])
        trace = self.trace

        Clock(dut.clk, drivers.CLOCK_PS, unit="ps",
              period_high=drivers.CLOCK_PS // 2).start(start_high=False)
        self.apb = drivers.apb_master(dut)
        self.driver = drivers.LinkDriver(dut, self.link_trace)
        self.streams = StreamMonitor(dut)
        self.status = StatusMonitor(dut) if self.probes else None
        self.bus = drivers.ApbMonitor(dut)
        self.board = sb.Scoreboard(self.result.frames, self.log)
        await drivers.initial_reset(dut, self.driver)

        # Each access is queued on the cycle before its setup cycle, after the
        # master has sampled that cycle's edge, so its setup phase opens on
        # the next edge when the master is idle.
        queue = {}
        for access in self.plan.accesses:
            queue.setdefault(access.cycle - 1, []).append(access)
        await ReadOnly()
        for access in queue.pop(-1, []):
            self.send(access)
        presets = windows(getattr(trace, "presets", []))

        # cycle loop under a watchdog
        cycles = max([trace.n_cycles] + [(a.done or a.held[1]) + 1 for a in self.plan.accesses])

        async def loop():
            for cycle in range(cycles):
                await RisingEdge(dut.clk)
                self.driver.apply(cycle)
                await ReadOnly()
                if cycle < trace.n_cycles:
                    self.board.check(cycle, self.streams.sample())
                    if self.probes:
                        self.status.sample(cycle)
                self.bus.sample(cycle)
                if cycle in presets and self.probes:
                    self.status.clear()
                for access in queue.get(cycle, []):
                    self.send(access)

        await with_timeout(loop(), (cycles + 64) * drivers.CLOCK_PS, "ps")
        for _ in range(8):
            await RisingEdge(dut.clk)
        self.finish()

    def send(self, access):
        if access.write:
            self.apb.write_nowait(access.offset, access.data, strb=access.strb)
        else:
            self.apb.read_nowait(access.offset)

    # -------------------------------------------------------------------------
    # End-of-test checks
    # -------------------------------------------------------------------------
    def finish(self):
        trace = self.trace
        result = self.result
        board = self.board

        # beats
        if board.mismatches:
            self.fail(f"{board.mismatches} stream beat(s) differ from the model")
        for frame in board.missing_frames():
            self.fail(f"model frame of event {frame.event} at cycle {frame.header_cycle} missed")

        # latency
        measured = sb.measure_latency(board.observed, trace, self.cfg.ref_port)
        heads = {}
        for frame, head, latency in measured:
            if head is None:
                self.fail(f"output header on cycle {frame.cycle} before any alignment")
                continue
            heads[head] = frame
            if head in trace.event_cycles:
                self.latencies.append(latency)
            if latency != LATENCY or latency > sb.LATENCY_MAX:
                self.fail(f"event {frame.header['event']}: latency {latency}, "
                          f"header in on cycle {head}, out on cycle {frame.cycle}")
        for head in sb.expected_headers(trace, self.cfg.ref_port):
            if head + LATENCY + FRAME <= trace.n_cycles and head not in heads:
                self.fail(f"event with header on cycle {head} gave no output frame")
        if self.latencies:
            figures = sorted(set(self.latencies))
            self.log.info("latency over %d events: %s cycles", len(self.latencies),
                          ", ".join(str(f) for f in figures))

        # output rules and invariants
        model_events = {e["head"]: e for e in result.events if not e.get("killed")}
        for head, frame in heads.items():
            event = model_events.get(head)
            if event is None or frame.cycle + FRAME > trace.n_cycles:
                continue
            phi_ctr = event["cfg"].phi_ctr
            for text in sb.frame_invariants(frame, phi_ctr):
                self.fail(text)
            for text in sb.track_invariant(frame, event, phi_ctr, self.sizes.ntrk):
                self.fail(text)
            for text in sb.neutral_invariant(frame, event, phi_ctr):
                self.fail(text)

        if self.probes:
            self.check_event_status()
            self.check_counters()

        self.check_bus()

    def check_bus(self):
        """Every access against its predicted cycles, pslverr and read data."""
        for text in self.bus.errors:
            self.fail(text)
        seen = self.bus.accesses
        if len(seen) != len(self.plan.accesses):
            self.fail(f"{len(seen)} APB accesses seen on the bus, {len(self.plan.accesses)} "
                      f"issued")
        for access, observed in zip(self.plan.accesses, seen):
            access.seen = observed
            where = f"{access.describe()}, setup on cycle {access.setup}"
            if observed["setup"] != access.setup or observed["write"] != access.write \
                    or observed["offset"] != access.offset:
                self.fail(f"{where}: bus shows setup on cycle {observed['setup']} of "
                          f"{'write' if observed['write'] else 'read'} at "
                          f"0x{observed['offset']:03x}")
                continue
            if observed["done"] is None:
                self.fail(f"{where}: never completed")
                continue
            allowed = access.held if access.held else (access.done, access.done)
            if not allowed[0] <= observed["done"] <= allowed[1]:
                self.fail(f"{where}: completed on cycle {observed['done']}, expected "
                          f"{allowed[0]}" + (f" or {allowed[1]}" if access.held else ""))
            if observed["pslverr"] != int(access.error):
                self.fail(f"{where}: pslverr {observed['pslverr']}, expected {int(access.error)}")
            if not access.write and access.expect is not None \
                    and observed["prdata"] != access.expect:
                self.fail(f"{where}: read 0x{observed['prdata']:08x}, expected "
                          f"0x{access.expect:08x}")

    def check_event_status(self):
        """Per-event input and vertex status on the schedule's cycles."""
        n = self.trace.n_cycles
        ingress = {r["cycle"]: r for r in self.status.events}
        frozen = {r["cycle"]: r for r in self.status.frozen}
        wanted_in = set()
        wanted_frz = set()
        for event in self.result.events:
            kill = event.get("frame").cut if event.get("frame") else None
            head = event["head"]
            tag = (event["number"] % 256) | (event["epoch"] << 8)
            where = f"event {event['number']} (header on cycle {head})"
            cycle = head + 51
            if cycle < n and (kill is None or cycle < kill):
                wanted_in.add(cycle)
                seen = ingress.get(cycle)
                if seen is None:
                    self.fail(f"{where}: no ing_evt_valid on cycle {cycle}")
                else:
                    want = {"tag": tag, "link_err": event["link_err"]}
                    want.update({"drop_" + k: v for k, v in event["drops"].items()})
                    for key, value in want.items():
                        if seen[key] != value:
                            self.fail(f"{where}: ing_evt {key} {seen[key]}, expected {value}")
            cycle = head + 75
            if cycle < n and (kill is None or cycle < kill):
                wanted_frz.add(cycle)
                seen = frozen.get(cycle)
                if seen is None:
                    self.fail(f"{where}: no vtx_frz_valid on cycle {cycle}")
                else:
                    want = {"tag": tag, "missing": event["vtx_miss"], "z0": event["z0"]}
                    for key, value in want.items():
                        if seen[key] != value:
                            self.fail(f"{where}: vtx_frz {key} {seen[key]}, expected {value}")
        for cycle in sorted(set(ingress) - wanted_in):
            self.fail(f"unexpected ing_evt_valid on cycle {cycle}")
        for cycle in sorted(set(frozen) - wanted_frz):
            self.fail(f"unexpected vtx_frz_valid on cycle {cycle}")

    def check_counters(self):
        want = self.result.status
        seen = self.status.counts
        for name in STATUS_SCALARS:
            if seen[name] != want[name]:
                self.fail(f"status {name}: {seen[name]} counted, model {want[name]}"
                          f"{self.count_cycles(name)}")
        for name in ("align_err", "proto_err"):
            if list(seen[name]) != list(want[name]):
                self.fail(f"status {name} per port: {seen[name]} counted, model {want[name]}"
                          f"{self.count_cycles(name)}")

    def count_cycles(self, name):
        """Cycles on which the design's and the model's increments differ.

        The model logs the port cycle and the design counts at the end of its
        own pipeline, so the model is shifted by the delay that lines up the
        most increments (0 to 8 cycles).
        """
        seen = {}
        want = {}
        for cycle, counter, port, amount in self.status.log:
            if counter == name:
                seen[(cycle, port)] = seen.get((cycle, port), 0) + amount
        for cycle, counter, port, amount in self.result.increments:
            if counter == name:
                want[(cycle, port)] = want.get((cycle, port), 0) + amount
        best = max(range(9), key=lambda d: sum(
            1 for (c, p), a in want.items() if seen.get((c + d, p)) == a))
        shifted = {(c + best, p): a for (c, p), a in want.items()}
        keys = sorted(set(seen) | set(shifted), key=lambda k: (k[0], -1 if k[1] is None else k[1]))
        diff = [(c, p, seen.get((c, p), 0), shifted.get((c, p), 0)) for c, p in keys
                if seen.get((c, p), 0) != shifted.get((c, p), 0)]
        return (f"\n    model delayed by {best} cycles; (cycle, port, design, model) where they "
                f"differ: {diff[:12]}")

    # -------------------------------------------------------------------------
    # Views for directed checks
    # -------------------------------------------------------------------------
    def frame_of(self, index):
        """Observed frame of trace event index, or None."""
        head = self.trace.event_cycles[index]
        for frame in self.board.observed:
            if frame.cycle == head + LATENCY:
                return frame
        return None

    def expect(self, condition, text):
        if not condition:
            self.fail(text)

    def conclude(self):
        if self.failures:
            raise AssertionError(f"{len(self.failures)} check(s) failed, first: "
                                 f"{self.failures[0]}")


async def run_events(dut, events, orbit_len=594, gaps_seed=None, resets=(), presets=(),
                     apb_after=(), cfg=None, bx0=0, accesses=(), lead=None, sizes=FULL):
    trace = event_trace(events, orbit_len, gaps_seed, resets, presets, cfg, bx0, lead)
    env = TopEnv(dut, trace, cfg, accesses, sizes)
    await env.run(apb_after=apb_after)
    return env


def boot_lead(cfg):
    """First header cycle that leaves room to write and commit cfg."""
    count = len(config_writes(1, cfg or Config()))
    return LEAD if count == 0 else max(LEAD, APB_CYCLES * (count + 1) + 4)


def event_trace(events, orbit_len=594, gaps_seed=None, resets=(), presets=(), cfg=None, bx0=0,
                lead=None):
    rng = None if gaps_seed is None else np.random.default_rng(gaps_seed)
    lead = boot_lead(cfg) if lead is None else lead
    trace = build_trace(events, bx0=bx0, orbit_len=orbit_len, lead=lead, gaps=rng)
    trace.resets = list(resets)
    trace.presets = list(presets)
    return trace


def set_orbits(trace, lengths, bx0=0):
    """Header BX and orbit flags for orbits of the listed lengths, the last repeated."""
    pos = 0
    orbit = 0
    for number, head in enumerate(trace.event_cycles):
        if pos == lengths[min(orbit, len(lengths) - 1)]:
            pos = 0
            orbit += 1
        bx = (bx0 + 6 * pos) % 4096
        old_bx = trace.bx[number]
        for port in trace.ports:
            beat = port.get(head)
            if beat is not None and beat[2]:
                port[head] = (words.encode_header(bx, pos == 0), beat[1], beat[2])
        for cycle in range(head, head + 73):
            word = trace.vtx.get(cycle)
            if word is not None and words.decode_vertex(word[0])["bx"] == old_bx:
                trace.vtx[cycle] = (words.encode_vertex(bx, words.decode_vertex(word[0])["z0"]),
                                    word[1])
        trace.bx[number] = bx
        pos += 1
    return trace


LAYOUT_CONFIG = ROOT / "syn" / "tq_pfc" / "config.mk"


def layout_sets(path=LAYOUT_CONFIG):
    """Names of the sets of layout capacities in the layout configuration."""
    return re.findall(r"^ifeq \(\$\(TQ_SIZE\),(\w+)\)$", pathlib.Path(path).read_text(), re.M)


def layout_sizes(name=None, path=LAYOUT_CONFIG):
    """Region capacities of one set that make pnr lays out (SIZE=name), by
    default the set named by TQ_LAYOUT_SIZE, or reduced."""
    name = name or os.environ.get("TQ_LAYOUT_SIZE", "reduced")
    text = pathlib.Path(path).read_text().replace("\\\n", " ")
    block = re.search(rf"^ifeq \(\$\(TQ_SIZE\),{name}\)\n(.*?)^endif", text, re.M | re.S)
    if block is None or "VERILOG_DEFINES" not in block.group(1):
        raise ValueError(f"no {name} VERILOG_DEFINES in {path}")
    sizes = Sizes.from_defines(block.group(1))
    if sizes == FULL:
        raise ValueError(f"{name} VERILOG_DEFINES in {path} give the full size")
    return sizes


def generator(seed):
    from tqmodel.gen import EventGen
    return EventGen(seed)


def quiet_event(vtx_cycle=10, vtx_z0=0):
    return EventSpec(vtx_z0=vtx_z0, vtx_cycle=vtx_cycle)


def spread_tracks(z0_list, pt=24):
    """Tracks in the core of every region, one per listed z0."""
    tracks = [[], [], []]
    spot = 0
    for region in range(6):
        i, j = divmod(region, 3)
        for z0 in z0_list:
            eta = (-288, 288)[i] + 40 * (spot % 5) - 80
            phi = (-160, 0, 160)[j] + 12 * (spot % 7) - 36
            tracks[spot % 3].append(obj(pt + spot, eta, phi, z0))
            spot += 1
    return tracks
