# =============================================================================
# chainenv.py : tq_pvfind, tq_pfc and tq_jetmet chain environment
# =============================================================================
import dataclasses
import os
import pathlib
import sys

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, with_timeout

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
for _path in (ROOT / "dv" / "model", ROOT / "dv" / "common", ROOT / "dv" / "top_jm",
              ROOT / "dv" / "top"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

import jmenv  # noqa: E402
import scoreboard as sb  # noqa: E402
import topenv  # noqa: E402
from jmmodel import words as jm_words  # noqa: E402
from jmmodel.config import CTRL_COMMIT as JM_COMMIT  # noqa: E402
from monitor import StreamMonitor  # noqa: E402
from pvmodel import PvModel, config as pv_config  # noqa: E402
from pvmodel import gen as pv_gen  # noqa: E402
from pvmodel import words as pv_words  # noqa: E402
from tqmodel import Config, EventSpec, Model  # noqa: E402
from tqmodel import words as pf_words  # noqa: E402
from tqmodel.gen import EventGen  # noqa: E402

FRAME = 48
LINKS = ("s_trk0", "s_trk1", "s_trk2", "s_had0", "s_had1", "s_em0", "s_em1", "s_mu")
BLOCKS = ("pv", "pf", "jm")
PREFIX = {"pv": "pv_", "pf": "", "jm": "jm_"}
VTX_FROM_PVFIND = 0
VTX_FROM_PORT = 1
PV_LATENCY = 63
PF_LATENCY = topenv.LATENCY
JM_LATENCY = jmenv.LATENCY
VTX_LAST = 72
STAGES = int(os.environ.get("TQ_CHAIN_STAGES", "4"))
DEPTH = int(os.environ.get("TQ_CHAIN_DEPTH", "9"))
CLOCK_PS = jmenv.CLOCK_PS
RESET_CYCLES = jmenv.RESET_CYCLES
APB_CYCLES = 3


# =============================================================================
# Stimulus
# =============================================================================
@dataclasses.dataclass
class ChainEvent:
    spec: EventSpec
    pv_z0: int


def chain_events(seed, count, spacing=0, full=()):
    """Generator events on all eight links with the true primary vertex of each.

    The tracks come from tq_pvfind's generator and the clusters and muons
    from tq_pfc's. With spacing, an event is drawn again until its primary
    vertex lies more than spacing LSB from the previous event's. Events
    whose index is in full carry 47 tracks on every track link.
    """
    tracks = pv_gen.EventGen(seed)
    packed = pv_gen.EventGen(seed + 1, full=True)
    objects = EventGen(seed + 2)
    out = []
    while len(out) < count:
        source = packed if len(out) in full else tracks
        event = source.event()
        if spacing and out and abs(event.pv_z0 - out[-1].pv_z0) <= spacing:
            continue
        calo = objects.pileup(n_pu=40, n_jets=2)
        spec = EventSpec(trk=[list(link) for link in event.links], had=calo.had, em=calo.em,
                         mu=calo.mu, vtx_cycle=None)
        out.append(ChainEvent(spec, event.pv_z0))
    return out


def link_trace(events, orbit_len, gaps_seed=None, pf_resets=(), lead=topenv.LEAD):
    """Port trace of the object links alone, the vertex link being tq_pvfind's."""
    specs = [dataclasses.replace(e.spec, vtx_cycle=None, extra_vtx=[]) for e in events]
    return topenv.event_trace(specs, orbit_len, gaps_seed, resets=pf_resets, lead=lead)


def vertex_link(pv, stages=STAGES):
    """tq_pvfind's model words as they reach tq_pfc's vertex link."""
    return {cycle + stages: (word, 1) for cycle, word in pv.words.items()}


def misrouted(pv, trace, stages=STAGES):
    """The vertex link with every word carrying the BX of the event after its own."""
    bx = dict(zip(trace.event_cycles, trace.bx))
    out = {}
    for event in pv.events:
        if not event.sent or event.head + FRAME not in bx:
            continue
        z0 = pv_words.decode_vertex(event.word)["z0"]
        out[event.word_cycle + stages] = (pf_words.encode_vertex(bx[event.head + FRAME], z0), 1)
    return out


def unchanged_events(env):
    """Events whose candidates stay the same when every word serves the next event.

    tq_pfc's model runs again on the misrouted vertex link, and a frame
    whose candidate beats all agree with the right run would not show the
    fault.
    """
    trace = dataclasses.replace(env.pf.trace, vtx=misrouted(env.pv, env.trace, env.stages))
    wrong = Model(Config(), mode="bit").run(trace, writes=env.pf.plan.writes)
    right = {frame.header_cycle: frame for frame in env.pf.result.frames}
    out = []
    for frame in wrong.frames:
        other = right.get(frame.header_cycle)
        if other is None or not frame.complete:
            continue
        if all(frame.beats[s][1:] == other.beats[s][1:] for s in range(3)):
            out.append(frame.event)
    return out


def jetmet_slots(result, n_cycles):
    """tq_pfc's model frames as tq_jetmet slots, idle where no frame leaves."""
    frames = {frame.header_cycle: frame for frame in result.frames}
    if not frames:
        raise ValueError("tq_pfc's model gave no frame")
    out = []
    head = min(frames)
    while head + FRAME <= n_cycles:
        frame = frames.get(head)
        if frame is None:
            slot = jm_words.Slot.idle()
        else:
            slot = jm_words.Slot([[jm_words.Beat(*beat) for beat in frame.beats[s]]
                                  for s in range(3)])
        out.append((head, slot))
        head += FRAME
    return out


# =============================================================================
# tq_pvfind registers
# =============================================================================
class PvBus:
    """tq_pvfind's accesses with their expected outcome, on a bus of their own."""

    def __init__(self):
        self.accesses = []
        self.free = 0

    def _place(self, setup):
        setup = self.free if setup is None else max(setup, self.free)
        self.free = setup + APB_CYCLES
        return setup

    def write(self, offset, data, setup=None, key=None):
        access = jmenv.Access(self._place(setup), True, offset, data, key=key)
        access.done = (access.setup + 2, access.setup + 2)
        self.accesses.append(access)
        return access

    def read(self, offset, setup=None, key=None):
        access = jmenv.Access(self._place(setup), False, offset, key=key)
        access.done = (access.setup + 2, access.setup + 2)
        self.accesses.append(access)
        return access


# =============================================================================
# Environment
# =============================================================================
class ChainEnv:
    """The three blocks on one trace, each output against its own model in series.

    tq_pvfind's model reads the object trace and gives the vertex words.
    Those words, delayed by the register stages, are tq_pfc's vertex link in
    its model, and tq_pfc's model frames are tq_jetmet's input slots.
    """

    def __init__(self, dut, events, orbit_len=6, gaps_seed=None, pf_resets=(), pf_reads=(),
                 stages=STAGES):
        if not 0 <= stages <= DEPTH:
            raise ValueError(f"{stages} vertex stages, the harness has {DEPTH}")
        self.dut = dut
        self.log = dut._log
        self.failures = []
        self.stages = stages

        trace = link_trace(events, orbit_len, gaps_seed, pf_resets)
        last = trace.event_cycles[-1]
        trace.n_cycles = max(trace.n_cycles, last + PF_LATENCY + JM_LATENCY + 2 * FRAME)
        self.trace = trace

        # tq_pvfind, committed to the short orbit before the first header
        bus = PvBus()
        bus.read(pv_config.REG_ID, key="pv.ID")
        bus.write(pv_config.REG_ORBIT_LEN, orbit_len, key="pv.ORBIT_LEN")
        bus.write(pv_config.REG_CTRL, pv_config.CTRL_COMMIT, key="pv.COMMIT")
        if bus.free > trace.event_cycles[0]:
            raise ValueError("tq_pvfind's configuration ends after the first header")
        end = last + PV_LATENCY + 4
        for name in ("LATENCY", "EVENT", "NO_VTX", "VTX_SENT", "TRK_SEL", "ERR"):
            bus.read(pv_config.REGISTERS[name], setup=end, key=f"pv.{name}")
        self.pv_bus = bus
        writes = [(a.done[0], a.offset, a.data, a.strb) for a in bus.accesses if a.write]
        self.pv = PvModel().run(trace.ports[:3], max(trace.n_cycles, bus.free + 2),
                                writes=writes)
        for access, error in zip([a for a in bus.accesses if a.write], self.pv.write_errors):
            access.error = error
        for access in bus.accesses:
            if not access.write:
                access.expect, access.error = self.pv.read(access.offset, access.setup + 1)
        trace.vtx = vertex_link(self.pv, stages)

        # tq_pfc, whose vertex link is the delayed m_vtx
        accesses = [topenv.apb_read(cycle, register, note=note)
                    for cycle, register, note in pf_reads]
        self.pf = topenv.TopEnv(dut, trace, cfg=Config(orbit_len=orbit_len),
                                accesses=accesses, probes=False)

        # tq_jetmet on tq_pfc's model frames
        stim = jmenv.Stimulus()
        stim.write("ORBIT_LEN", orbit_len)
        stim.write("CTRL", JM_COMMIT)
        for head, slot in jetmet_slots(self.pf.result, trace.n_cycles - FRAME):
            stim.slot(slot, head=head, drive=False)
        stim.status_reads()
        if stim.n_cycles() > trace.n_cycles:
            raise ValueError(f"tq_jetmet accesses run to cycle {stim.n_cycles()}, the trace "
                             f"ends on {trace.n_cycles}")
        self.stim = stim
        self.jm = jmenv.JetMetEnv(dut, stim, prefix="jm_", drive=False)

        self.n_cycles = max(trace.n_cycles, bus.free + 2)
        self.vtx_seen = {}
        self.vtx_mismatches = []
        self.pv_latencies = []
        self.headers = {}
        self.link_words = {}
        self.offsets = {}

    def fail(self, text):
        self.failures.append(text)
        self.log.error(text)

    def expect(self, condition, text):
        if not condition:
            self.fail(text)

    # -------------------------------------------------------------------------
    # Pins
    # -------------------------------------------------------------------------
    def _drive_links(self, cycle):
        for port, signals in enumerate(self.links):
            beat = self.trace.ports[port].get(cycle)
            state = (0, 0, 0, 0) if beat is None else (1, beat[0], beat[1], beat[2])
            if state != self.link_state[port]:
                for signal, value in zip(signals, state):
                    signal.value = int(value)
                self.link_state[port] = state

    def _drive_resets(self, cycle):
        wanted = {"pv": (1, 1), "jm": (1, 1),
                  "pf": (0 if cycle in self.pf_areset else 1,
                         0 if cycle in self.pf_preset else 1)}
        for block, (aresetn, presetn) in wanted.items():
            if self.reset_state.get(block) != (aresetn, presetn):
                getattr(self.dut, f"{PREFIX[block]}aresetn").value = aresetn
                getattr(self.dut, f"{PREFIX[block]}presetn").value = presetn
                self.reset_state[block] = (aresetn, presetn)

    def _sample_vertex(self, cycle):
        dut = self.dut
        seen = (int(dut.m_vtx_tvalid.value), dut.m_vtx_tdata.value.to_unsigned(),
                int(dut.m_vtx_tlast.value))
        want = self.pv.expected(cycle)
        if seen != want:
            self.vtx_mismatches.append((cycle, seen, want))
        if seen[0]:
            self.vtx_seen[cycle] = seen[1]

    def _sample_link(self, cycle):
        dut = self.dut
        if int(dut.s_trk0_tvalid.value) and int(dut.s_trk0_tuser.value):
            self.headers[cycle] = dut.s_trk0_tdata.value.to_unsigned() & 0xFFF
        if int(dut.pf_vtx_tvalid.value):
            self.link_words[cycle] = dut.pf_vtx_tdata.value.to_unsigned()

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False)
        self.links = [tuple(getattr(dut, f"{prefix}_{name}")
                            for name in ("tvalid", "tdata", "tlast", "tuser"))
                      for prefix in LINKS]
        self.pf_areset = topenv.windows(self.trace.resets)
        self.pf_preset = topenv.windows(getattr(self.trace, "presets", []))
        masters = {block: jmenv.apb_master(dut, PREFIX[block]) for block in BLOCKS}
        pins = {block: jmenv.ApbPins(dut, PREFIX[block], getattr(dut, f"{PREFIX[block]}presetn"))
                for block in BLOCKS}
        pf = self.pf
        pf.apb = masters["pf"]
        pf.bus = pins["pf"]
        pf.streams = StreamMonitor(dut)
        pf.board = sb.Scoreboard(pf.result.frames, self.log)
        self.jm.apb = masters["jm"]
        self.jm.bus = pins["jm"]
        self.pv_pins = pins["pv"]

        # initial reset of all three blocks, tq_pvfind on tq_pfc's vertex link
        dut.vtx_sel.value = VTX_FROM_PVFIND
        dut.vtx_stages.value = self.stages
        for signals in self.links + [(dut.s_vtx_tvalid, dut.s_vtx_tdata, dut.s_vtx_tlast)]:
            for signal in signals:
                signal.value = 0
        self.link_state = [(0, 0, 0, 0)] * len(LINKS)
        self.reset_state = {}
        for block in BLOCKS:
            getattr(dut, f"{PREFIX[block]}aresetn").value = 0
            getattr(dut, f"{PREFIX[block]}presetn").value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)

        # accesses are queued on the cycle before their setup cycle
        queue = {}
        for access in pf.plan.accesses:
            queue.setdefault(access.cycle - 1, []).append(("pf", access))
        for access in self.stim.accesses:
            queue.setdefault(access.setup - 1, []).append(("jm", access))
        for access in self.pv_bus.accesses:
            queue.setdefault(access.setup - 1, []).append(("pv", access))
        await ReadOnly()
        for block, access in queue.pop(-1, []):
            self._send(masters[block], access)

        async def loop():
            for cycle in range(self.n_cycles):
                await RisingEdge(dut.clk)
                self._drive_resets(cycle)
                self._drive_links(cycle)
                await ReadOnly()
                self._sample_vertex(cycle)
                self._sample_link(cycle)
                if cycle < self.trace.n_cycles:
                    pf.board.check(cycle, pf.streams.sample())
                    self.jm.sample(cycle)
                for block in BLOCKS:
                    pins[block].sample(cycle)
                for block, access in queue.get(cycle, []):
                    self._send(masters[block], access)

        await with_timeout(loop(), (self.n_cycles + 64) * CLOCK_PS, "ps")
        for _ in range(8):
            await RisingEdge(dut.clk)
        self.finish()

    @staticmethod
    def _send(master, access):
        if access.write:
            master.write_nowait(access.offset, access.data, strb=access.strb)
        else:
            master.read_nowait(access.offset)

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def finish(self):
        self.pf.finish()
        self.jm.finish()
        self.check_vertex()
        self.check_pv_bus()
        self.offsets = self.link_offsets()
        self.failures = self.pf.failures + self.jm.failures + self.failures

    def check_vertex(self):
        if self.vtx_mismatches:
            self.fail(f"{len(self.vtx_mismatches)} m_vtx cycle(s) differ from the model")
            for cycle, seen, want in self.vtx_mismatches[:8]:
                self.log.error("  cycle %d: seen tvalid %d tdata 0x%016x tlast %d, expected "
                               "tvalid %d tdata 0x%016x tlast %d", cycle, *seen, *want)
        self.pv_latencies = []
        for cycle, word in sorted(self.vtx_seen.items()):
            head = self.event_of_word(cycle, word)
            if head is None:
                self.fail(f"vertex word on cycle {cycle} matches no event's BX")
                continue
            self.pv_latencies.append(cycle - head)
        for value in set(self.pv_latencies):
            self.expect(value == PV_LATENCY, f"tq_pvfind latency {value}, specified "
                                              f"{PV_LATENCY}")
            self.expect(value + self.stages <= VTX_LAST, f"vertex word reaches tq_pfc on "
                                                          f"cycle {value + self.stages} of its "
                                                          f"event")

    def link_offsets(self):
        """Cycle of each word on tq_pfc's vertex link after the input header of its BX."""
        out = {}
        for cycle, word in sorted(self.link_words.items()):
            bx = pf_words.decode_vertex(word)["bx"]
            heads = [h for h, value in self.headers.items()
                     if h < cycle <= h + 2 * FRAME and value == bx]
            if not heads:
                self.fail(f"word on tq_pfc's vertex link on cycle {cycle} matches no header's BX")
                continue
            out[cycle] = cycle - max(heads)
        return out

    def event_of_word(self, cycle, word):
        """Header cycle of the newest event whose BX the word carries."""
        bx = pv_words.decode_vertex(word)["bx"]
        heads = [h for n, h in enumerate(self.trace.event_cycles)
                 if h < cycle <= h + 2 * FRAME and self.trace.bx[n] == bx]
        return heads[0] if heads else None

    def check_pv_bus(self):
        for text in self.pv_pins.errors[:8]:
            self.fail(f"tq_pvfind APB: {text}")
        seen = self.pv_pins.accesses
        if len(seen) != len(self.pv_bus.accesses):
            self.fail(f"tq_pvfind APB: {len(seen)} accesses on the pins, "
                      f"{len(self.pv_bus.accesses)} issued")
        for access, observed in zip(self.pv_bus.accesses, seen):
            access.seen = observed
            where = f"tq_pvfind {access.key}, setup on cycle {access.setup}"
            if observed["setup"] != access.setup or observed["done"] != access.done[0]:
                self.fail(f"{where}: seen setup {observed['setup']}, done {observed['done']}")
                continue
            if observed["pslverr"] != int(access.error):
                self.fail(f"{where}: pslverr {observed['pslverr']}, model {int(access.error)}")
            if not access.write and observed["prdata"] != access.expect:
                self.fail(f"{where}: read 0x{observed['prdata']:08x}, model "
                          f"0x{access.expect:08x}")

    # -------------------------------------------------------------------------
    # Views
    # -------------------------------------------------------------------------
    def block_latencies(self):
        return {"tq_pvfind": sorted(set(self.pv_latencies)),
                "tq_pfc": sorted(set(self.pf.latencies)),
                "tq_jetmet": sorted(set(self.jm.latencies))}

    def pf_read(self, note):
        """Read data of the tq_pfc access with this note, or None."""
        for access in self.pf.plan.accesses:
            if access.note == note and access.seen and access.seen["done"] is not None:
                return access.seen["prdata"]
        return None

    def conclude(self):
        if self.failures:
            raise AssertionError(f"{len(self.failures)} check(s) failed, first: "
                                 f"{self.failures[0]}")
