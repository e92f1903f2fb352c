# =============================================================================
# jm_ctrl_model.py : cycle reference of tq_jm_ctrl from its specification
# =============================================================================
import copy
import pathlib
import re
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from common import tqrun  # noqa: E402

MASK32 = 0xFFFFFFFF

# =============================================================================
# Figures of the interface specification
# =============================================================================
FRAME = 48
LATENCY = 150
NSTREAM = 3
BX_W = 12
BX_STEP = 6
ORBIT_LEN_MIN = 4
CONE_R_MAX = 127

# cycles of the event, cycle 0 = input header beats at the ports
T_HDR = 1
T_MET_START = 3
T_LOAD = 49
T_RANK = 144
T_TAKE = LATENCY

# input header word
IHDR_ORBIT = 12
IHDR_VTX_MISS = 13
IHDR_IN_TRUNC = 14
IHDR_LINK_ERR = 15

# register map: name -> (offset, access, reset)
REG = {
    "ID": (0x000, "RO", 0x54514A4D),
    "LATENCY": (0x004, "RO", 0x00000096),
    "CTRL": (0x008, "RW", 0),
    "STATE": (0x010, "RO", 0),
    "EVENT": (0x014, "RO", 0),
    "ORBIT": (0x018, "RO", 0),
    "ERR": (0x01C, "W1C", 0),
    "VERSION": (0x020, "RO", 0x00000100),
    "SEED_THR": (0x100, "ST", 0x14),
    "CONE_R": (0x104, "ST", 0x5C),
    "JET_THR": (0x108, "ST", 0x3C),
    "ETA_MAX": (0x10C, "ST", 0x226),
    "ORBIT_LEN": (0x110, "ST", 0x252),
}
ADDR = {name: offset for name, (offset, _, _) in REG.items()}
STAGING = [name for name, (_, access, _) in REG.items() if access == "ST"]
FIELD_W = {"SEED_THR": 14, "CONE_R": 8, "JET_THR": 16, "ETA_MAX": 12, "ORBIT_LEN": 10}
COUNT_BASE = 0x200
COUNTERS = ["ALIGN_PF0", "ALIGN_PF1", "ALIGN_PF2", "PROTO_PF0", "PROTO_PF1", "PROTO_PF2",
            "JET_TRUNC", "JET_SAT", "MET_SAT"]
NCOUNT = len(COUNTERS)
CTRL_COMMIT, CTRL_RESYNC, CTRL_CLEAR = 1, 2, 4


def count_addr(name):
    return COUNT_BASE + 4 * COUNTERS.index(name)


def default_config():
    return {name: REG[name][2] for name in STAGING}


# =============================================================================
# Bank layout and record fields, from the shared header of the block
# =============================================================================
def read_ranges():
    text = (tqrun.RTL / "tq_jm_defs.vh").read_text()
    ranges = {}
    for name, body in re.findall(r"^`define\s+(TQJ_\w+)\s+(.*?)\s*$", text, re.M):
        m = re.fullmatch(r"(\d+):(\d+)", body)
        if m:
            ranges[name] = (int(m.group(1)), int(m.group(2)))
        elif re.fullmatch(r"\d+", body):
            ranges[name] = (int(body), int(body))
    return ranges


RANGE = read_ranges()


def put(word, name, value):
    hi, lo = RANGE[name]
    width = hi - lo + 1
    return word | ((value & ((1 << width) - 1)) << lo)


def get(word, name):
    hi, lo = RANGE[name]
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


def pack_config(cfg):
    word = 0
    for name in STAGING:
        word = put(word, "TQJ_CFG_" + name, cfg[name])
    return word


def pack_hinfo(ev):
    word = 0
    word = put(word, "TQJ_HINFO_BX", ev.bx)
    word = put(word, "TQJ_HINFO_ORBIT", ev.orbit)
    word = put(word, "TQJ_HINFO_VTX_MISS", ev.vtx_miss)
    word = put(word, "TQJ_HINFO_IN_TRUNC", ev.in_trunc)
    word = put(word, "TQJ_HINFO_LINK_ERR", ev.link_err)
    word = put(word, "TQJ_HINFO_EPOCH", ev.epoch)
    word = put(word, "TQJ_HINFO_PROTO", ev.proto)
    word = put(word, "TQJ_HINFO_ALIGN", int(any(ev.align)))
    word = put(word, "TQJ_HINFO_EVNUM", ev.number)
    return word


def tag(ev):
    return (ev.epoch << 8) | (ev.number & 0xFF)


class Event:
    def __init__(self, **kw):
        self.__dict__.update(kw)


# =============================================================================
# Cycle model
# =============================================================================
class JmCtrlModel:
    """One step per clock cycle: outputs of the cycle, then the state after it.

    The cycle on which the header is seen in stage 1 is cycle 1 of the event
    and is kept as the event's start h.  Every other cycle of the event is
    h - 1 + its number.
    """

    def __init__(self):
        self.synced = False
        self.cycle = 0
        self.resync = False
        self.aligned = False
        self.events = []
        self.newest = None
        self.epoch = 0
        self.banks = [default_config(), default_config()]
        self.ready = False
        self.latch = None
        self.reset_apb_side()

    def reset_apb_side(self):
        self.staging = default_config()
        self.commit = 0
        self.counts = [0] * NCOUNT
        self.sticky = 0

    # -------------------------------------------------------------------------
    # Register read image
    # -------------------------------------------------------------------------
    def read_image(self, addr, opening):
        """(mapped, read_only, staged, value) of a word address."""
        addr &= 0xFFC
        if COUNT_BASE <= addr < COUNT_BASE + 4 * NCOUNT:
            return True, False, False, self.counts[(addr - COUNT_BASE) // 4]
        name = next((n for n, a in ADDR.items() if a == addr), None)
        if name is None:
            return False, False, False, 0
        access = REG[name][1]
        newest = opening or self.newest
        if name in ("ID", "LATENCY", "VERSION"):
            value = REG[name][2]
        elif name == "CTRL":
            value = self.commit
        elif name == "STATE":
            epoch = opening.epoch if opening else self.epoch
            value = epoch | (int(self.aligned or opening is not None) << 1)
        elif name == "EVENT":
            value = newest.number if newest else 0
        elif name == "ORBIT":
            value = newest.orbit_count if newest else 0
        elif name == "ERR":
            value = self.sticky
        else:
            value = self.staging[name]
        return True, access == "RO", access == "ST", value

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def header_event(self, i, dp):
        """The event whose header cycle this is, or None."""
        seen = i["ing_hdr_seen"]
        words = [(i["ing_hdr_word"] >> (64 * s)) & ((1 << 64) - 1) for s in range(NSTREAM)]
        ev = None
        if dp and not self.aligned and seen & 1 and (words[0] >> IHDR_ORBIT) & 1:
            bx = words[0] & ((1 << BX_W) - 1)
            ev = Event(number=0, bx=bx, orbit_bx=bx, pos=0, orbit_count=0)
        elif dp and self.aligned and self.cycle == self.newest.h + FRAME:
            prev = self.newest
            wrap = prev.pos + 1 == self.banks[self.epoch]["ORBIT_LEN"]
            ev = Event(number=(prev.number + 1) & MASK32, orbit_bx=prev.orbit_bx,
                       pos=0 if wrap else prev.pos + 1,
                       bx=prev.orbit_bx if wrap else (prev.bx + BX_STEP) % (1 << BX_W),
                       orbit_count=(prev.orbit_count + int(wrap)) & MASK32)
        if ev is None:
            return None
        ev.h = self.cycle
        ev.orbit = int(ev.pos == 0)
        ev.snapshot = bool(ev.orbit and self.commit)
        ev.epoch = self.epoch ^ int(ev.snapshot)
        ev.proto = 0
        ev.align = []
        for s in range(NSTREAM):
            present = (seen >> s) & 1
            bad = not present
            bad |= (words[s] & ((1 << BX_W) - 1)) != ev.bx
            bad |= ((words[s] >> IHDR_ORBIT) & 1) != ev.orbit
            bad |= s > 0 and bool(seen & 1) and words[s] != words[0]
            ev.align.append(bool(bad))
        present = [s for s in range(NSTREAM) if (seen >> s) & 1]
        ev.vtx_miss = int(any((words[s] >> IHDR_VTX_MISS) & 1 for s in present))
        ev.in_trunc = int(any((words[s] >> IHDR_IN_TRUNC) & 1 for s in present))
        ev.link_err = int(any((words[s] >> IHDR_LINK_ERR) & 1 for s in present))
        return ev

    def step(self, i):
        out = {}
        c = self.cycle
        dp = bool(i["aresetn"]) and not self.resync
        out["dp_rst_n"] = int(dp)

        # header, alignment and frame beat
        ev = self.header_event(i, dp)
        aligning = ev is not None and not self.aligned
        out["hdr"] = ev
        out["ing_active"] = int(dp and (self.aligned or aligning))
        if out["ing_active"]:
            out["ing_beat"] = 0 if ev else (c - self.newest.h) % FRAME
        out["epoch"] = self.epoch
        out["cfg_bank0"] = pack_config(self.banks[0])
        out["cfg_bank1"] = pack_config(self.banks[1])

        # strobes of the events in flight
        out["met_start"] = out["cone_load"] = out["os_rank"] = 0
        take = False
        align_inc = [0] * NSTREAM
        for e in self.events:
            age = c - e.h
            if age == T_MET_START - T_HDR:
                out["met_start"] = 1
            if age == T_LOAD - T_HDR:
                out["cone_load"] = 1
                out["cone_load_sel"] = e.number & 1
                out["cone_load_tag"] = tag(e)
            if age == T_RANK - T_HDR:
                out["os_rank"] = 1
                out["os_rank_sel"] = e.number & 1
                out["os_hinfo"] = pack_hinfo(e)
            if age == T_TAKE - T_HDR:
                take = True
            if age == 1:
                align_inc = [int(a) for a in e.align]
        out["take"] = take

        # APB completion
        presetn = i["presetn"]
        pready = self.ready and presetn
        out["pready"] = int(pready)
        out["pslverr"] = 0
        out["prdata"] = 0
        write = None
        if pready:
            latch = self.latch
            fail = latch["error"] or (latch["write"] and latch["staged"] and self.commit)
            out["pslverr"] = int(bool(fail))
            if not latch["write"]:
                out["prdata"] = latch["data"]
            elif not fail:
                write = latch
        first = i["psel"] and i["penable"] and not self.ready
        latch = None
        if first:
            mapped, read_only, staged, image = self.read_image(i["paddr"], ev)
            mask = sum(0xFF << (8 * b) for b in range(4) if (i["pstrb"] >> b) & 1)
            merged = (image & ~mask & MASK32) | (i["pwdata"] & mask)
            error = not mapped
            addr = i["paddr"] & 0xFFC
            if i["pwrite"]:
                error = error or read_only
                if addr == ADDR["CONE_R"] and (merged & 0xFF) > CONE_R_MAX:
                    error = True
                if addr == ADDR["ORBIT_LEN"] and (merged & 0x3FF) < ORBIT_LEN_MIN:
                    error = True
            latch = dict(write=bool(i["pwrite"]), addr=addr, error=error, staged=staged,
                         data=image, merged=merged, ones=i["pwdata"] & mask,
                         strb=i["pstrb"], wdata=i["pwdata"])

        # ---------------------------------------------------------------------
        # State after the cycle
        # ---------------------------------------------------------------------
        # protocol errors of beats 0 to 47 arrive on cycles 2 to 49
        proto = i["ing_proto_err"]
        if proto:
            for e in self.events:
                if 1 <= c - e.h <= FRAME:
                    e.proto = 1

        if ev is not None:
            self.events.append(ev)
            self.newest = ev
            self.aligned = True
        if not dp:
            self.events = []
            self.newest = None
            self.aligned = False
        self.events = [e for e in self.events if c - e.h < LATENCY]

        if ev is not None and ev.snapshot:
            self.banks[1 - self.epoch] = copy.deepcopy(self.staging)
            self.epoch ^= 1
            self.commit = 0
        if not i["aresetn"] and not presetn:
            self.banks = [default_config(), default_config()]
            self.epoch = 0

        # status increments
        inc = align_inc + [(proto >> s) & 1 for s in range(NSTREAM)]
        inc += [int(take and i["os_stat_jet_trunc"]), int(take and i["os_stat_jet_sat"]),
                int(take and i["os_stat_met_sat"])]

        clear = [False] * NCOUNT
        sticky_clear = 0
        self.resync = False
        if presetn and write is not None:
            addr = write["addr"]
            if COUNT_BASE <= addr < COUNT_BASE + 4 * NCOUNT:
                if write["strb"] & 1 and write["wdata"] & 1:
                    clear[(addr - COUNT_BASE) // 4] = True
            elif addr == ADDR["CTRL"]:
                if write["strb"] & 1:
                    self.commit = write["wdata"] & CTRL_COMMIT
                    self.resync = bool(write["wdata"] & CTRL_RESYNC)
                    if write["wdata"] & CTRL_CLEAR:
                        clear = [True] * NCOUNT
                        sticky_clear = (1 << NCOUNT) - 1
            elif addr == ADDR["ERR"]:
                sticky_clear |= write["ones"] & ((1 << NCOUNT) - 1)
            else:
                name = next(n for n, a in ADDR.items() if a == addr)
                if name in STAGING:
                    width = 7 if name == "CONE_R" else FIELD_W[name]
                    self.staging[name] = write["merged"] & ((1 << width) - 1)

        for k in range(NCOUNT):
            base = 0 if clear[k] else self.counts[k]
            self.counts[k] = min(base + inc[k], MASK32)
        self.sticky &= ~sticky_clear
        for k in range(NCOUNT):
            if inc[k]:
                self.sticky |= 1 << k

        self.ready = bool(presetn and first)
        self.latch = latch
        if not presetn:
            self.reset_apb_side()
            self.resync = False
        if not i["aresetn"] and not presetn:
            self.synced = True

        self.cycle += 1
        return out
