# =============================================================================
# model.py : transaction-level model of tq_jetmet
# =============================================================================
from . import algo, words
from .config import (BEAT_LAST, BX_MOD, BX_STEP, CNT_ALIGN, CNT_JET_SAT, CNT_JET_TRUNC,
                     CNT_MET_SAT, CNT_PROTO, CONE_R_MAX, COUNT_MAX, CTRL_CLEAR, CTRL_COMMIT,
                     CTRL_RESYNC, FRAME, ID_VALUE, LAG_ALIGN, LAG_PROTO, LATENCY, MASK32,
                     NCAND_FRAME, NCOUNT, NJET_FRAME, NRANK_FRAME, NSTREAM, ORBIT_LEN_MIN,
                     OUT_BEATS, REG_COUNT, REG_CTRL, REG_EVENT, REG_ERR, REG_ID, REG_LATENCY,
                     REG_ORBIT, REG_STATE, REG_VERSION, STAGING, T_STATUS, VERSION_VALUE, Config)
from .words import CANDIDATE_BEATS, IDLE

RO_REGS = (REG_ID, REG_LATENCY, REG_STATE, REG_EVENT, REG_ORBIT, REG_VERSION)

# default cycles after beat 0 of the last slot
DEFAULT_APB = 24
DEFAULT_RESET = FRAME - 1


class JetMetModel:
    """Reference model of tq_jetmet, one call per 48-cycle frame slot.

    Time. Every call has a cycle in the testbench's own cycle count. A slot's
    cycle is that of its beat 0 and defaults to the previous slot's plus 48.
    An APB write's cycle is the cycle on which it completes, a read's the
    first cycle of its access phase, and a reset's the first cycle on which
    it is low. Calls must come in time order. A cycle given after slot k
    must lie in cycles 1 to 48 of slot k (2 to 49 for the datapath reset),
    so that the snapshot on cycle 1 of slot k + 1 sees exactly the writes
    completed before it. Without a cycle, APB accesses after slot k take
    cycles 24, 25 and so on of slot k, each one after the call before, and
    resets start on cycle 47. Status increments are dated, so a read sees
    exactly those that reached a counter before its cycle; counters and err
    give the values a read on cycle 47 of the last slot would return.

    mode "bit" is the bit-accurate model; "float" replaces the missing-energy
    words with double-precision values rounded to the word fields.
    """

    def __init__(self, nrank=NRANK_FRAME, njet=NJET_FRAME, mode="bit"):
        if not 1 <= nrank <= NRANK_FRAME or not 1 <= njet <= NJET_FRAME:
            raise ValueError(f"capacities nrank {nrank}, njet {njet}")
        if mode not in ("bit", "float"):
            raise ValueError(mode)
        self.nrank = nrank
        self.njet = njet
        self.mode = mode
        self.banks = [Config(), Config()]
        self.frames = []
        self._frame_at = {}
        self.events = []
        self.last_event_info = None
        self._increments = []
        self._base = [0] * NCOUNT
        self._err_base = [0] * NCOUNT
        self._hist = [(None, {"staging": Config(), "commit": False, "event": 0, "orbit": 0,
                              "epoch": 0, "aligned": False})]
        self._counter = None
        self._cycle0 = None
        self._now = None
        self._last_apb = None
        self._dp_windows = []
        self._p_windows = []

    # -------------------------------------------------------------------------
    # Register history
    # -------------------------------------------------------------------------
    def _state_at(self, cycle):
        for start, item in reversed(self._hist):
            if start is None or start <= cycle:
                return item
        return self._hist[0][1]

    @property
    def _reg(self):
        return self._hist[-1][1]

    def _set(self, start, **changes):
        last_start = self._hist[-1][0]
        if last_start is not None and start < last_start:
            raise RuntimeError(f"register change from cycle {start} after one from {last_start}")
        state = dict(self._reg)
        state.update(changes)
        if last_start == start:
            self._hist[-1] = (start, state)
        else:
            self._hist.append((start, state))

    # -------------------------------------------------------------------------
    # Time
    # -------------------------------------------------------------------------
    def slot_cycle(self):
        """Cycle of beat 0 of the last slot passed."""
        return self._cycle0

    def _window(self, low, high):
        base = -FRAME if self._cycle0 is None else self._cycle0
        return base + low, base + high

    def _time(self, cycle, default, low, high, what):
        first, last = self._window(low, high)
        if cycle is None:
            cycle = self._window(default, default)[0]
            if self._now is not None:
                cycle = max(cycle, self._now + 1)
        cycle = int(cycle)
        if self._cycle0 is not None and not first <= cycle <= last:
            raise ValueError(f"{what} on cycle {cycle}, outside {first}..{last} of this slot")
        if self._now is not None and cycle < self._now:
            raise ValueError(f"{what} on cycle {cycle} before cycle {self._now}")
        self._now = cycle
        return cycle

    def _in_preset(self, cycle):
        return any(first <= cycle <= last for first, last in self._p_windows)

    # -------------------------------------------------------------------------
    # Status counters
    # -------------------------------------------------------------------------
    def _count(self, cycle, index, amount=1):
        self._increments.append((cycle, index, amount))

    def counters_at(self, cycle):
        """Counters as a read whose access phase starts on cycle returns them."""
        totals = [0] * NCOUNT
        for when, index, amount in self._increments:
            if self._base[index] <= when < cycle:
                totals[index] += amount
        return [min(t, COUNT_MAX) for t in totals]

    def err_at(self, cycle):
        value = 0
        for when, index, _ in self._increments:
            if self._err_base[index] <= when < cycle:
                value |= 1 << index
        return value

    def _read_cycle(self):
        if self._cycle0 is None:
            return 0 if self._now is None else self._now
        return max(self._cycle0 + FRAME - 1, self._now)

    @property
    def counters(self):
        return self.counters_at(self._read_cycle())

    @property
    def err(self):
        return self.err_at(self._read_cycle())

    @property
    def event(self):
        return self._reg["event"]

    @property
    def orbit(self):
        return self._reg["orbit"]

    @property
    def epoch(self):
        return self._reg["epoch"]

    @property
    def aligned(self):
        return self._counter is not None

    @property
    def staging(self):
        return self._reg["staging"].copy()

    @property
    def commit(self):
        return self._reg["commit"]

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------
    def datapath_reset(self, cycle=None, length=1):
        """aresetn low on length cycles from cycle; returns the frames it cuts."""
        first = self._time(cycle, DEFAULT_RESET, 2, FRAME + 1, "datapath reset")
        return self._datapath_reset(first, length)

    def _datapath_reset(self, first, length):
        last = first + length - 1
        self._dp_windows.append((first, last))
        self._counter = None
        self._set(first + 1, event=0, orbit=0, aligned=False)
        # the edge that samples the reset low clears every pipeline stage, so
        # nothing reaches a counter or m_jet after the reset's first cycle
        self._increments = [item for item in self._increments if item[0] <= first]
        cut = []
        for frame in self.frames:
            if frame["cycle"] + OUT_BEATS - 1 > first and frame["cut"] is None:
                frame["cut"] = max(first + 1, frame["cycle"])
                cut.append(frame)
        return cut

    def register_reset(self, cycle=None, length=1):
        """presetn low on length cycles from cycle."""
        first = self._time(cycle, DEFAULT_RESET, 1, FRAME, "register reset")
        self._register_reset(first, length)

    def _register_reset(self, first, length):
        last = first + length - 1
        self._p_windows.append((first, last))
        self._set(first + 1, staging=Config(), commit=False)
        self._base = [max(b, last + 1) for b in self._base]
        self._err_base = [max(b, last + 1) for b in self._err_base]

    def both_reset(self, cycle=None, length=1):
        """aresetn and presetn low together."""
        first = self._time(cycle, DEFAULT_RESET, 2, FRAME, "reset")
        cut = self._datapath_reset(first, length)
        self._register_reset(first, length)
        self.banks = [Config(), Config()]
        self._set(first + 1, epoch=0)
        return cut

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def apb_write(self, offset, data, strb=0xF, cycle=None):
        """Write completing on cycle; returns pslverr."""
        w = self._time(cycle, DEFAULT_APB, 1, FRAME, "APB write")
        if self._in_preset(w):
            raise ValueError(f"no APB access completes on cycle {w}, presetn is low")
        self._last_apb = w
        offset &= 0xFFC
        data = int(data) & MASK32
        mask = 0
        for byte in range(4):
            if strb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        during = self._state_at(w)

        if offset in STAGING:
            name, width = STAGING[offset]
            staging = self._reg["staging"]
            old = getattr(staging, name)
            value = ((old & ~mask) | (data & mask)) & ((1 << width) - 1)
            if during["commit"]:
                return True
            if name == "cone_r" and value > CONE_R_MAX:
                return True
            if name == "orbit_len" and value < ORBIT_LEN_MIN:
                return True
            self._set(w + 1, staging=staging.updated(**{name: value}))
            return False
        if offset == REG_CTRL:
            if not strb & 1:
                return False
            self._set(w + 1, commit=bool(data & CTRL_COMMIT))
            if data & CTRL_CLEAR:
                self._base = [max(b, w) for b in self._base]
                self._err_base = [max(b, w) for b in self._err_base]
            if data & CTRL_RESYNC:
                self._resync(w + 1)
            return False
        if offset == REG_ERR:
            bits = data & mask
            for index in range(NCOUNT):
                if bits >> index & 1:
                    self._err_base[index] = max(self._err_base[index], w)
            return False
        if REG_COUNT <= offset < REG_COUNT + 4 * NCOUNT:
            index = (offset - REG_COUNT) // 4
            if strb & 1 and data & 1:
                self._base[index] = max(self._base[index], w)
            return False
        if offset in RO_REGS:
            return True
        return True

    def _resync(self, cycle):
        self._datapath_reset(cycle, 1)

    def apb_read(self, offset, cycle=None):
        """Read whose access phase starts on cycle; returns (data, pslverr)."""
        a = self._time(cycle, DEFAULT_APB, 1, FRAME, "APB read")
        if self._in_preset(a + 1):
            raise ValueError(f"no APB read completes on cycle {a + 1}, presetn is low")
        self._last_apb = a
        offset &= 0xFFC
        state = self._state_at(a)
        if offset == REG_ID:
            return ID_VALUE, False
        if offset == REG_LATENCY:
            return LATENCY, False
        if offset == REG_CTRL:
            return int(state["commit"]), False
        if offset == REG_STATE:
            return (self._epoch_at(a) & 1) | (int(state["aligned"]) << 1), False
        if offset == REG_EVENT:
            return state["event"] & MASK32, False
        if offset == REG_ORBIT:
            return state["orbit"] & MASK32, False
        if offset == REG_ERR:
            return self.err_at(a), False
        if offset == REG_VERSION:
            return VERSION_VALUE, False
        if offset in STAGING:
            return getattr(state["staging"], STAGING[offset][0]), False
        if REG_COUNT <= offset < REG_COUNT + 4 * NCOUNT:
            return self.counters_at(a)[(offset - REG_COUNT) // 4], False
        return 0, True

    def _epoch_at(self, cycle):
        return self._state_at(cycle)["epoch"]

    # -------------------------------------------------------------------------
    # Slots
    # -------------------------------------------------------------------------
    def slot(self, slot, cycle=None):
        """The 15 output words of the slot's event, or None when it is not aligned."""
        if self._cycle0 is None:
            h = int(cycle) if cycle is not None else 0 if self._now is None else self._now + 1
        else:
            h = self._cycle0 + FRAME if cycle is None else int(cycle)
            if h < self._cycle0 + FRAME:
                raise ValueError(f"slot on cycle {h} overlaps the slot on {self._cycle0}")
            if self._counter is not None and h != self._cycle0 + FRAME:
                raise ValueError("an aligned block takes a slot every 48 cycles")
        if self._last_apb is not None and h < self._last_apb:
            raise ValueError(f"slot on cycle {h} before the APB access on {self._last_apb}")
        self._cycle0 = h
        self._now = h

        if self._in_dp_reset(h) or self._in_dp_reset(h + 1):
            self._counter = None
            self.last_event_info = None
            return None
        if self._counter is None:
            self._check_unaligned(slot, h)
            head = slot.streams[0][0]
            if not (head.tvalid and head.tuser and words.field(head.tdata, 12, 1)):
                self.last_event_info = None
                return None
            bx = words.field(head.tdata, 0, 12)
            self._counter = {"event": 0, "orbit": 0, "pos": 0, "bx": bx, "orbit_bx": bx}
            aligning = True
        else:
            self._advance()
            aligning = False
        return self._event(slot, h, aligning)

    def _in_dp_reset(self, cycle):
        return any(first <= cycle <= last for first, last in self._dp_windows)

    def _check_unaligned(self, slot, h):
        for b in range(1, FRAME):
            beat = slot.streams[0][b]
            if self._in_dp_reset(h + b) or self._in_dp_reset(h + b + 1):
                continue
            after = all(h + b > last for _, last in self._dp_windows)
            if after and beat.tvalid and beat.tuser and words.field(beat.tdata, 12, 1):
                raise ValueError(f"aligning header on beat {b}; the model aligns on beat 0 only")

    def next_header(self):
        """(bx, orbit) that the counters give the next event, or None when unaligned."""
        if self._counter is None:
            return None
        counter = self._counter
        if counter["pos"] + 1 == self.banks[self._reg["epoch"]].orbit_len:
            return counter["orbit_bx"], 1
        return (counter["bx"] + BX_STEP) % BX_MOD, 0

    def _advance(self):
        counter = self._counter
        length = self.banks[self._reg["epoch"]].orbit_len
        counter["event"] = (counter["event"] + 1) & MASK32
        if counter["pos"] + 1 == length:
            counter.update(pos=0, bx=counter["orbit_bx"], orbit=(counter["orbit"] + 1) & MASK32)
        else:
            counter.update(pos=counter["pos"] + 1, bx=(counter["bx"] + BX_STEP) % BX_MOD)

    # -------------------------------------------------------------------------
    # One event
    # -------------------------------------------------------------------------
    def _snapshot(self, h):
        epoch = self._reg["epoch"]
        if self._counter["pos"] == 0 and self._reg["commit"]:
            self.banks[1 - epoch] = self._reg["staging"].copy()
            epoch ^= 1
            self._set(h + 1, epoch=epoch)
            self._set(h + 2, commit=False)
            return epoch, True
        return epoch, False

    def _checks(self, slot):
        """Per stream: header word or None, protocol-error beats, taken candidate beats."""
        out = []
        for s in range(NSTREAM):
            beats = slot.streams[s]
            proto = []
            taken = set()
            head = beats[0]
            header = head.tdata if head.tvalid and head.tuser else None
            if header is not None and head.tlast:
                proto.append(0)
            for b in range(1, FRAME):
                beat = beats[b]
                if b in CANDIDATE_BEATS:
                    if (beat.tvalid and not beat.tuser
                            and bool(beat.tlast) == (b == BEAT_LAST)):
                        taken.add(b)
                    else:
                        proto.append(b)
                elif beat.tvalid:
                    proto.append(b)
            out.append({"header": header, "proto": proto, "taken": taken})
        return out

    def _event(self, slot, h, aligning):
        counter = self._counter
        self._set(h + 1, event=counter["event"], orbit=counter["orbit"], aligned=True)
        epoch, snapshot = self._snapshot(h)
        cfg = self.banks[epoch].copy()

        # frame and header checks
        streams = self._checks(slot)
        start = 1 if counter["pos"] == 0 else 0
        reference = streams[0]["header"]
        align = []
        for s, info in enumerate(streams):
            word = info["header"]
            bad = (word is None or words.field(word, 0, 12) != counter["bx"]
                   or words.field(word, 12, 1) != start
                   or (s > 0 and reference is not None and word != reference))
            align.append(bool(bad))
        present = [info["header"] for info in streams if info["header"] is not None]
        passed = {name: int(any(words.field(w, bit, 1) for w in present))
                  for name, bit in (("vtx_miss", 13), ("in_trunc", 14), ("link_err", 15))}
        proto_err = int(any(info["proto"] for info in streams))
        align_err = int(any(align))

        # candidates
        cands = []
        for index in range(NCAND_FRAME):
            s, b = words.position(index)
            cands.append(slot.streams[s][b].tdata if b in streams[s]["taken"] else 0)
        jet = algo.jets(cands, cfg, self.nrank, self.njet)
        met = algo.met(cands, cfg, self.nrank, self.mode)

        header = words.out_header(counter["bx"], start, passed["vtx_miss"], passed["in_trunc"],
                                  passed["link_err"], epoch, proto_err, align_err,
                                  int(jet["trunc"]), int(jet["sat"]), int(met["sat"]),
                                  counter["event"])
        out = [header] + jet["words"] + met["words"]

        # status
        for s in range(NSTREAM):
            if align[s]:
                self._count(h + LAG_ALIGN, CNT_ALIGN + s)
            for b in streams[s]["proto"]:
                self._count(h + b + LAG_PROTO, CNT_PROTO + s)
        for flag, index in ((jet["trunc"], CNT_JET_TRUNC), (jet["sat"], CNT_JET_SAT),
                            (met["sat"], CNT_MET_SAT)):
            if flag:
                self._count(h + T_STATUS, index)

        info = {"event": counter["event"], "orbit": counter["orbit"], "pos": counter["pos"],
                "bx": counter["bx"], "head": h, "aligning": aligning, "epoch": epoch,
                "snapshot": snapshot, "cfg": cfg, "headers": [i["header"] for i in streams],
                "align": align, "proto": [list(i["proto"]) for i in streams],
                "passed": passed, "cands": cands, "jets": jet["jets"], "ranked": jet["ranked"],
                "jet_trunc": jet["trunc"], "jet_sat": jet["sat"], "met": met,
                "met_sat": met["sat"], "words": out}
        self.last_event_info = info
        self.events.append(info)
        frame = {"event": counter["event"], "cycle": h + LATENCY, "words": out, "cut": None}
        self.frames.append(frame)
        self._frame_at[frame["cycle"]] = frame
        return out

    # -------------------------------------------------------------------------
    # Output stream
    # -------------------------------------------------------------------------
    def m_jet(self, cycle):
        """Beat on m_jet on cycle, from the frames given so far."""
        for b in range(OUT_BEATS):
            frame = self._frame_at.get(cycle - b)
            if frame is None:
                continue
            if frame["cut"] is not None and cycle >= frame["cut"]:
                return IDLE
            return words.output_beats(frame["words"])[b]
        return IDLE

    def idle_slot(self, cycle=None):
        """A slot with every stream silent."""
        return self.slot(words.Slot.idle(), cycle)

