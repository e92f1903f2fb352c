# =============================================================================
# topenv.py : top-level environment shared by the top-level test modules
# =============================================================================
import pathlib
import sys

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, with_timeout

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "common"))

from tqmodel import Config, EventSpec, Model, build_trace, obj  # noqa: E402

import drivers  # noqa: E402
import scoreboard as sb  # noqa: E402
from monitor import StatusMonitor, StreamMonitor  # noqa: E402

FRAME = 48
LATENCY = 133
LEAD = 10
CAPACITY = {"trk": 22, "had": 15, "em": 12, "mu": 2}
STATUS_SCALARS = ("drop_trk", "drop_had", "drop_em", "drop_mu", "out_trunc", "vtx_missing",
                  "vtx_late", "vtx_unmatched", "vtx_dup", "out_of_sector")


# =============================================================================
# Environment
# =============================================================================
class TopEnv:
    """One trace through the block, compared beat by beat with the model."""

    def __init__(self, dut, trace, cfg=None):
        self.dut = dut
        self.log = dut._log
        self.trace = trace
        self.cfg = cfg or Config()
        self.result = Model(self.cfg, mode="bit").run(trace)
        self.failures = []
        self.latencies = []

    def fail(self, text):
        self.failures.append(text)
        self.log.error(text)

    async def run(self, apb_after=()):
        dut = self.dut
        trace = self.trace
        if getattr(trace, "writes", None):
            raise ValueError("register writes need the register map")

        Clock(dut.clk, drivers.CLOCK_PS, unit="ps",
              period_high=drivers.CLOCK_PS // 2).start(start_high=False)
        self.apb = drivers.apb_master(dut)
        self.driver = drivers.LinkDriver(dut, trace)
        self.streams = StreamMonitor(dut)
        self.status = StatusMonitor(dut)
        self.board = sb.Scoreboard(self.result.frames, self.log)
        await drivers.initial_reset(dut, self.driver)

        # The first read is queued before the edge that opens cycle 0, so
        # its setup phase is the first cycle after both resets.
        self.apb_ids = [self.apb.read_nowait(0x000)]
        presets = set()
        for first, last in getattr(trace, "presets", []):
            presets.update(range(first, last + 1))
        read_cycles = set(apb_after)

        # cycle loop under a watchdog
        cycles = trace.n_cycles

        async def loop():
            for cycle in range(cycles):
                await RisingEdge(dut.clk)
                self.driver.apply(cycle)
                await ReadOnly()
                self.board.check(cycle, self.streams.sample())
                self.status.sample(cycle)
                if cycle in presets:
                    self.status.clear()
                if cycle in read_cycles:
                    self.apb_ids.append(self.apb.read_nowait(0x000))

        await with_timeout(loop(), (cycles + 64) * drivers.CLOCK_PS, "ps")
        for _ in range(8):
            await RisingEdge(dut.clk)
        self.finish()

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
            for text in sb.frame_invariants(frame, self.cfg.phi_ctr):
                self.fail(text)
            for text in sb.track_invariant(frame, event, self.cfg.phi_ctr):
                self.fail(text)
            for text in sb.neutral_invariant(frame, event, self.cfg.phi_ctr):
                self.fail(text)

        self.check_event_status()
        self.check_counters()

        # register accesses
        done = len(self.apb.queue_rx)
        if done < len(self.apb_ids):
            self.fail(f"{len(self.apb_ids) - done} APB read(s) of {len(self.apb_ids)} "
                      f"did not complete")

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
                     apb_after=(), cfg=None, bx0=0):
    rng = None if gaps_seed is None else np.random.default_rng(gaps_seed)
    trace = build_trace(events, bx0=bx0, orbit_len=orbit_len, lead=LEAD, gaps=rng)
    trace.resets = list(resets)
    trace.presets = list(presets)
    env = TopEnv(dut, trace, cfg)
    await env.run(apb_after=apb_after)
    return env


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
