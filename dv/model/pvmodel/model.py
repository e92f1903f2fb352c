# =============================================================================
# model.py : tq_pvfind bit-accurate vertex finder and block model
# =============================================================================
import dataclasses
import math

from tqmodel.model import Model as PfcModel

from . import words
from .config import (BX_MOD, BX_STEP, CNT_ALIGN, CNT_NO_VTX, CNT_PROTO, CNT_TRK_SEL,
                     CNT_VTX_SENT, COUNT_MAX, CTRL_CLEAR, CTRL_COMMIT, CTRL_RESYNC, FRAME,
                     ID_VALUE, LAG_SEL, LAG_WORD, MASK32, NCOUNT, NLINK, ORBIT_LEN_MIN,
                     REF_PORT_MAX, REG_COUNT, REG_CTRL, REG_ERR, REG_EVENT, REG_ID, REG_LATENCY,
                     REG_ORBIT, REG_REF_PORT, REG_STATE, REG_VERSION, STAGING,
                     SUM_MAX, VERSION_VALUE, WIN_MAX, WIN_MIN, Z0_OFFSET, PvConfig)


# =============================================================================
# Vertex arithmetic
# =============================================================================
@dataclasses.dataclass
class Vertex:
    """Peak search of one event. z0, sum, n and q are None when no word is sent."""

    found: bool
    z0:    object
    sum:   object
    peak:  int
    s:     int
    n:     object
    q:     object
    hist:  list = dataclasses.field(repr=False, default_factory=list)


def selected(track, cfg):
    return track["pt"] >= cfg.pt_min and abs(track["eta"]) <= cfg.eta_max


def weight(track, cfg):
    return min(track["pt"], cfg.pt_max)


def bin_of(z0, cfg):
    return (z0 + Z0_OFFSET) >> cfg.bin_shift


def histogram(tracks, cfg):
    """H[b] of the selected tracks of one event."""
    hist = [0] * cfg.nbin
    for track in tracks:
        if selected(track, cfg):
            hist[bin_of(track["z0"], cfg)] += weight(track, cfg)
    return hist


def window_sums(hist, window):
    padded = list(hist) + [0] * window
    return [sum(padded[b:b + window]) for b in range(len(hist))]


def peak_of(hist, cfg):
    """Peak bin and its window sum, the lowest bin winning a tie."""
    sums = window_sums(hist, cfg.window)
    best = 0
    for b, value in enumerate(sums):
        if value > sums[best]:
            best = b
    return best, sums[best]


def vertex_of(hist, cfg):
    peak, total = peak_of(hist, cfg)
    if total == 0 or total < cfg.peak_min:
        return Vertex(False, None, None, peak, total, None, None, list(hist))
    shift = cfg.bin_shift
    padded = list(hist) + [0] * cfg.window
    n = sum(k * padded[peak + k] for k in range(cfg.window))
    q = (n << shift) // total
    z0 = (peak << shift) - Z0_OFFSET + (1 << (shift - 1)) + q
    return Vertex(True, z0, min(total, SUM_MAX), peak, total, n, q, list(hist))


def find_vertex(tracks, cfg=None):
    """Bit-accurate vertex of one event from its accepted tracks (pt, eta, z0)."""
    cfg = cfg or PvConfig()
    return vertex_of(histogram(tracks, cfg), cfg)


def z0_double(tracks, cfg=None):
    """Double-precision pT-weighted mean of the peak window's bin centres, or None."""
    cfg = cfg or PvConfig()
    hist = histogram(tracks, cfg)
    found = vertex_of(hist, cfg)
    if not found.found:
        return None
    width = float(1 << cfg.bin_shift)
    total = 0.0
    moment = 0.0
    for b in range(found.peak, min(found.peak + cfg.window, cfg.nbin)):
        centre = width * b - Z0_OFFSET + (width - 1.0) / 2.0
        total += hist[b]
        moment += hist[b] * centre
    return moment / total


def round_half_up(value):
    return int(math.floor(value + 0.5))


# =============================================================================
# Block model
# =============================================================================
@dataclasses.dataclass
class Event:
    number: int
    head:   int
    bx:     int
    orbit:  int
    pos:    int
    epoch:  int = 0
    cfg:    PvConfig = None
    snapshot: bool = False
    aligning: bool = False
    kill:   object = None
    tracks: list = dataclasses.field(default_factory=list)
    vertex: Vertex = None
    word:   object = None
    word_cycle: int = 0
    sent:   bool = False
    align_err: list = dataclasses.field(default_factory=lambda: [False] * NLINK)
    proto_err: list = dataclasses.field(default_factory=lambda: [0] * NLINK)


class _Links:
    """tq_pfc's eight-port trace view of the three track links."""

    def __init__(self, links):
        self.ports = [links[0], links[1], links[2]] + [{} for _ in range(5)]


def _mask(strb):
    return sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)


class PvRun:
    """Everything PvModel.run predicts for one test."""

    def __init__(self, cfg, n_cycles):
        self.cfg = cfg
        self.n_cycles = n_cycles
        self.latency = cfg.latency
        self.events = []
        self.words = {}
        self.write_errors = []
        self.increments = []
        self.clears = [[] for _ in range(NCOUNT)]
        self.err_clears = [[] for _ in range(NCOUNT)]
        self.history = []
        self.reset_cycles = set()

    # -------------------------------------------------------------------------
    # Register history
    # -------------------------------------------------------------------------
    def state_at(self, cycle):
        found = self.history[0][1]
        for start, state in self.history:
            if start > cycle:
                break
            found = state
        return found

    def _set(self, start, **changes):
        state = dict(self.history[-1][1])
        state.update(changes)
        if self.history[-1][0] == start:
            self.history[-1] = (start, state)
        elif self.history[-1][0] < start:
            self.history.append((start, state))
        else:
            raise RuntimeError(f"register change from cycle {start} after one from "
                               f"{self.history[-1][0]}")

    # -------------------------------------------------------------------------
    # Status
    # -------------------------------------------------------------------------
    @staticmethod
    def _base(clears, cycle):
        return max([base for seen, base in clears if seen <= cycle], default=0)

    def counters_at(self, cycle):
        """Counters as a read whose access phase starts on cycle returns them."""
        totals = [0] * NCOUNT
        bases = [self._base(self.clears[i], cycle) for i in range(NCOUNT)]
        for when, index, amount in self.increments:
            if bases[index] <= when < cycle:
                totals[index] += amount
        return [min(total, COUNT_MAX) for total in totals]

    def err_at(self, cycle):
        bases = [self._base(self.err_clears[i], cycle) for i in range(NCOUNT)]
        value = 0
        for when, index, _ in self.increments:
            if bases[index] <= when < cycle:
                value |= 1 << index
        return value

    @property
    def counters(self):
        return self.counters_at(self.n_cycles)

    def read(self, offset, cycle):
        """(data, pslverr) of a read whose access phase starts on cycle."""
        offset &= 0xFFC
        state = self.state_at(cycle)
        if offset == REG_ID:
            return ID_VALUE, False
        if offset == REG_LATENCY:
            return self.latency, False
        if offset == REG_VERSION:
            return VERSION_VALUE, False
        if offset == REG_CTRL:
            return int(state["commit"]), False
        if offset == REG_REF_PORT:
            return state["ref_port"], False
        if offset == REG_STATE:
            return state["epoch"] | (int(state["aligned"]) << 1), False
        if offset == REG_EVENT:
            return state["event"] & MASK32, False
        if offset == REG_ORBIT:
            return state["orbit"] & MASK32, False
        if offset == REG_ERR:
            return self.err_at(cycle), False
        if offset in STAGING:
            return getattr(state["staging"], STAGING[offset][0]), False
        if REG_COUNT <= offset < REG_COUNT + 4 * NCOUNT:
            return self.counters_at(cycle)[(offset - REG_COUNT) // 4], False
        return 0, True

    # -------------------------------------------------------------------------
    # Views
    # -------------------------------------------------------------------------
    def event_at(self, head):
        for event in self.events:
            if event.head == head:
                return event
        return None

    def expected(self, cycle):
        """(tvalid, tdata, tlast) of m_vtx on cycle."""
        word = self.words.get(cycle)
        return (0, 0, 0) if word is None else (1, word, 1)


class PvModel:
    """Cycle-level model of tq_pvfind over one whole test.

    links holds one dict per track link, {cycle: (tdata, tlast, tuser)}, with
    a beat for every cycle on which tvalid is high. aresets and presets are
    (first, last) windows of cycles with the reset low. writes are
    (cycle, offset, data, strb) with cycle the completing cycle of the
    access. Cycle t is the value on the ports at clock edge t. Both banks and
    the staging copy start at their reset values, as after both resets.

    run returns a PvRun: events (every aligned event with its word or None),
    words ({cycle: word} of m_vtx), write_errors (pslverr of each write),
    read(offset, cycle) and counters_at(cycle). The model takes no snapshot
    on a cycle with the datapath in reset, a case the specification leaves
    open, so tests keep resets off cycle 1 of an orbit start.
    """

    def __init__(self, bin_shift=2):
        self.cfg = PvConfig(bin_shift=bin_shift)

    def run(self, links, n_cycles, aresets=(), presets=(), writes=()):
        run = PvRun(self.cfg, n_cycles)
        self._control(run, links, n_cycles, aresets, presets, writes)
        for event in run.events:
            self._datapath(run, links, event)
        run.increments.sort(key=lambda item: item[0])
        return run

    # -------------------------------------------------------------------------
    # Control: resets, APB writes, alignment, counters, snapshots
    # -------------------------------------------------------------------------
    def _control(self, run, links, n_cycles, aresets, presets, writes):
        defaults = self.cfg.defaults()
        areset = set()
        for first, last in aresets:
            areset.update(range(first, last + 1))
        preset = set()
        preset_last = {}
        for first, last in presets:
            preset.update(range(first, last + 1))
            for t in range(first, last + 1):
                preset_last[t] = last
        datapath = set(areset)
        by_cycle = {}
        for index, (cycle, offset, data, strb) in enumerate(writes):
            if cycle in by_cycle:
                raise ValueError(f"two APB writes complete on cycle {cycle}")
            if cycle in preset:
                raise ValueError(f"no APB write completes on cycle {cycle}, presetn is low")
            by_cycle[cycle] = (index, offset, data, strb)
        errors = [None] * len(writes)

        banks = [defaults.copy(), defaults.copy()]
        epoch = 0
        staging = defaults.copy()
        commit = False
        ref_port = 0
        counter = None
        next_head = None
        pending = None
        run.history = [(0, {"staging": staging, "commit": False, "ref_port": 0, "epoch": 0,
                            "aligned": False, "event": 0, "orbit": 0})]

        for t in range(n_cycles):
            commit_before = commit
            ref_before = ref_port

            # snapshot on cycle 1 of an orbit start
            if pending is not None and pending.head + 1 == t:
                event = pending
                pending = None
                if event.pos == 0 and commit and t not in datapath:
                    banks[1 - epoch] = staging.copy()
                    epoch ^= 1
                    commit = False
                    event.snapshot = True
                    run._set(t, epoch=epoch)
                    run._set(t + 1, commit=False)
                event.epoch = epoch
                event.cfg = banks[epoch].copy()

            # APB write completing on t
            if t in by_cycle:
                index, offset, data, strb = by_cycle[t]
                error, changes = self._write(run, t, offset, data, strb, staging, commit_before,
                                             ref_port)
                errors[index] = error
                if "staging" in changes:
                    staging = changes["staging"]
                if "commit" in changes:
                    commit = changes["commit"]
                if "ref_port" in changes:
                    ref_port = changes["ref_port"]
                if changes.get("resync"):
                    datapath.add(t + 1)
                if changes:
                    run._set(t + 1, **{k: v for k, v in changes.items() if k != "resync"})

            # register reset
            if t in preset:
                staging = defaults.copy()
                commit = False
                ref_port = 0
                base = preset_last[t] + 1
                for index in range(NCOUNT):
                    run.clears[index].append((t + 1, base))
                    run.err_clears[index].append((t + 1, base))
                run._set(t + 1, staging=staging, commit=False, ref_port=0)
                if t in areset:
                    banks = [defaults.copy(), defaults.copy()]
                    epoch = 0
                    run._set(t + 1, epoch=0)

            # datapath reset or resync
            if t in datapath:
                run.reset_cycles.add(t)
                counter = None
                next_head = None
                run._set(t + 1, aligned=False, event=0, orbit=0)
                continue

            # alignment and frame starts
            if counter is None:
                beat = links[ref_before].get(t)
                if beat is None or not beat[2] or not words.decode_header(beat[0])["orbit"]:
                    continue
                bx = words.decode_header(beat[0])["bx"]
                counter = {"event": 0, "pos": 0, "bx": bx, "orbit_bx": bx, "orbit": 0}
                aligning = True
            elif t == next_head:
                length = banks[epoch].orbit_len
                counter["event"] = (counter["event"] + 1) & MASK32
                if counter["pos"] + 1 == length:
                    counter.update(pos=0, bx=counter["orbit_bx"],
                                   orbit=(counter["orbit"] + 1) & MASK32)
                else:
                    counter.update(pos=counter["pos"] + 1, bx=(counter["bx"] + BX_STEP) % BX_MOD)
                aligning = False
            else:
                continue
            event = Event(counter["event"], t, counter["bx"], int(counter["pos"] == 0),
                          counter["pos"], aligning=aligning)
            run.events.append(event)
            run._set(t + 1, aligned=True, event=counter["event"], orbit=counter["orbit"])
            pending = event
            next_head = t + FRAME

        if pending is not None:
            pending.epoch = epoch
            pending.cfg = banks[epoch].copy()
        run.write_errors = errors
        run.datapath_cycles = sorted(datapath)

    def _write(self, run, t, offset, data, strb, staging, commit, ref_port):
        """pslverr and register changes of a write completing on t."""
        offset &= 0xFFC
        data = int(data) & MASK32
        mask = _mask(strb)
        if offset in STAGING:
            name, width = STAGING[offset]
            value = ((getattr(staging, name) & ~mask) | (data & mask)) & ((1 << width) - 1)
            if commit:
                return True, {}
            if name == "window" and not WIN_MIN <= value <= WIN_MAX:
                return True, {}
            if name == "orbit_len" and value < ORBIT_LEN_MIN:
                return True, {}
            return False, {"staging": staging.updated(**{name: value})}
        if offset == REG_CTRL:
            if not strb & 1:
                return False, {}
            if data & CTRL_CLEAR:
                for index in range(NCOUNT):
                    run.clears[index].append((t + 1, t))
                    run.err_clears[index].append((t + 1, t))
            changes = {"commit": bool(data & CTRL_COMMIT)}
            if data & CTRL_RESYNC:
                changes["resync"] = True
            return False, changes
        if offset == REG_REF_PORT:
            value = ((ref_port & ~mask) | (data & mask)) & 3
            if value > REF_PORT_MAX:
                return True, {}
            return False, {"ref_port": value}
        if offset == REG_ERR:
            bits = data & mask
            for index in range(NCOUNT):
                if bits >> index & 1:
                    run.err_clears[index].append((t + 1, t))
            return False, {}
        if REG_COUNT <= offset < REG_COUNT + 4 * NCOUNT:
            if strb & 1 and data & 1:
                run.clears[(offset - REG_COUNT) // 4].append((t + 1, t))
            return False, {}
        # read-only or unmapped
        return True, {}

    # -------------------------------------------------------------------------
    # Event datapath
    # -------------------------------------------------------------------------
    def _datapath(self, run, links, event):
        h = event.head
        later = [c for c in run.datapath_cycles if c >= h]
        event.kill = later[0] if later else None
        log = []
        accepted, _ = PfcModel._framing(_Links(links),
                                        {"head": h, "bx": event.bx, "orbit": event.orbit}, log)
        increments = []
        for when, name, port, amount in log:
            if port is None or port >= NLINK:
                continue
            if name == "align_err":
                event.align_err[port] = True
                increments.append((when, CNT_ALIGN + port, amount))
            else:
                event.proto_err[port] += 1
                increments.append((when, CNT_PROTO + port, amount))

        per_cycle = {}
        for port, c, word in accepted:
            track = words.decode_track(word)
            track.update(link=port, cycle=c)
            event.tracks.append(track)
            if selected(track, event.cfg):
                per_cycle[c] = per_cycle.get(c, 0) + 1
        for c, count in sorted(per_cycle.items()):
            increments.append((h + c + LAG_SEL, CNT_TRK_SEL, count))

        event.vertex = find_vertex(event.tracks, event.cfg)
        event.word_cycle = h + run.latency
        if event.vertex.found:
            event.word = words.vertex_word(event.bx, event.vertex.z0, event.vertex.sum)
            increments.append((event.word_cycle + LAG_WORD, CNT_VTX_SENT, 1))
        else:
            increments.append((event.word_cycle + LAG_WORD, CNT_NO_VTX, 1))

        # the first reset cycle still presents a word already registered
        event.sent = event.word is not None and (event.kill is None or
                                                 event.kill >= event.word_cycle)
        if event.sent:
            run.words[event.word_cycle] = event.word
        if event.kill is not None:
            increments = [item for item in increments if item[0] <= event.kill]
        run.increments += increments
