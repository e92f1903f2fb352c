# =============================================================================
# tb_pv_ctrl.py : tq_pv_ctrl alignment, schedule, register and status bench
# =============================================================================
import copy
import pathlib
import random
import re
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event as Trigger
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from common import tqrun  # noqa: E402

MASK32 = 0xFFFFFFFF

# =============================================================================
# Figures of the interface specification
# =============================================================================
FRAME = 48
LATENCY = 63
NLINK = 3
BX_W = 12
BX_MASK = (1 << BX_W) - 1
BX_STEP = 6
ORBIT_LEN_MIN = 4
WIN_MIN, WIN_MAX = 1, 4
REF_PORT_MAX = 2

# cycles of the event, cycle 0 = header beat on the links
T_HDR = 1
T_COPY = 51
T_PEAK = 52

# register map: name -> (offset, access, reset)
REG = {
    "ID": (0x000, "RO", 0x54515056),
    "LATENCY": (0x004, "RO", 0x0000003F),
    "CTRL": (0x008, "RW", 0),
    "REF_PORT": (0x00C, "RW", 0),
    "STATE": (0x010, "RO", 0),
    "EVENT": (0x014, "RO", 0),
    "ORBIT": (0x018, "RO", 0),
    "ERR": (0x01C, "W1C", 0),
    "VERSION": (0x020, "RO", 0x00000100),
    "PT_MIN": (0x100, "ST", 0x8),
    "PT_MAX": (0x104, "ST", 0x200),
    "ETA_MAX": (0x108, "ST", 0x226),
    "WINDOW": (0x10C, "ST", 0x3),
    "PEAK_MIN": (0x110, "ST", 0x1),
    "ORBIT_LEN": (0x114, "ST", 0x252),
}
ADDR = {name: offset for name, (offset, _, _) in REG.items()}
STAGING = [name for name, (_, access, _) in REG.items() if access == "ST"]
FIELD_W = {"PT_MIN": 14, "PT_MAX": 14, "ETA_MAX": 12, "WINDOW": 3, "PEAK_MIN": 16,
           "ORBIT_LEN": 10, "REF_PORT": 2}
COUNT_BASE = 0x200
COUNTERS = ["ALIGN_TRK0", "ALIGN_TRK1", "ALIGN_TRK2", "PROTO_TRK0", "PROTO_TRK1", "PROTO_TRK2",
            "NO_VTX", "VTX_SENT", "TRK_SEL"]
NCOUNT = len(COUNTERS)
CTRL_COMMIT, CTRL_RESYNC, CTRL_CLEAR = 1, 2, 4
CFG_FIELD = {"PT_MIN": "TQV_CFG_PT_MIN", "PT_MAX": "TQV_CFG_PT_MAX",
             "ETA_MAX": "TQV_CFG_ETA_MAX", "WINDOW": "TQV_CFG_WIN",
             "PEAK_MIN": "TQV_CFG_PEAK_MIN", "ORBIT_LEN": "TQV_CFG_ORBIT_LEN"}


def count_addr(name):
    return COUNT_BASE + 4 * COUNTERS.index(name)


def bit(name):
    return 1 << COUNTERS.index(name)


def default_config():
    return {name: REG[name][2] for name in STAGING}


# =============================================================================
# Bank and tag layout, from the shared header of the block
# =============================================================================
def read_ranges():
    text = (tqrun.RTL / "tq_pv_defs.vh").read_text()
    ranges = {}
    for name, body in re.findall(r"^`define\s+(TQV_\w+)\s+(.*?)\s*$", text, re.M):
        m = re.fullmatch(r"(\d+):(\d+)", body)
        if m:
            ranges[name] = (int(m.group(1)), int(m.group(2)))
        elif re.fullmatch(r"\d+", body):
            ranges[name] = (int(body), int(body))
    return ranges


RANGE = read_ranges()


def put(word, name, value):
    hi, lo = RANGE[name]
    return word | ((value & ((1 << (hi - lo + 1)) - 1)) << lo)


def get(word, name):
    hi, lo = RANGE[name]
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


def pack_config(cfg):
    word = 0
    for name in STAGING:
        word = put(word, CFG_FIELD[name], cfg[name])
    return word


def tag(ev):
    word = put(0, "TQV_TAG_EV", ev.number)
    word = put(word, "TQV_TAG_EPOCH", ev.epoch)
    return put(word, "TQV_TAG_BX", ev.bx)


class Event:
    def __init__(self, **kw):
        self.__dict__.update(kw)


# =============================================================================
# Cycle reference
# =============================================================================
class PvCtrlModel:
    """One step per clock cycle: outputs of the cycle, then the state after it.

    The cycle on which the reference header sits in the ingress input
    register is cycle 1 of the event and is kept as the event's start h.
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
        self.ref_port = 0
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
        elif name == "REF_PORT":
            value = self.ref_port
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

    @staticmethod
    def refused(addr, merged):
        if addr == ADDR["WINDOW"]:
            return not WIN_MIN <= merged & 0x7 <= WIN_MAX
        if addr == ADDR["ORBIT_LEN"]:
            return merged & 0x3FF < ORBIT_LEN_MIN
        if addr == ADDR["REF_PORT"]:
            return merged & 0x3 > REF_PORT_MAX
        return False

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def header_event(self, i, dp):
        """The event whose cycle 1 this is, or None."""
        ref = self.ref_port
        ev = None
        if (dp and not self.aligned and (i["hdr_valid"] >> ref) & 1
                and (i["hdr_orbit"] >> ref) & 1):
            bx = (i["hdr_bx"] >> (BX_W * ref)) & BX_MASK
            ev = Event(number=0, bx=bx, orbit_bx=bx, pos=0, orbit_count=0)
        elif dp and self.aligned and self.cycle == self.newest.h + FRAME:
            prev = self.newest
            wrap = prev.pos + 1 == self.banks[self.epoch]["ORBIT_LEN"]
            ev = Event(number=(prev.number + 1) & MASK32, orbit_bx=prev.orbit_bx,
                       pos=0 if wrap else prev.pos + 1,
                       bx=prev.orbit_bx if wrap else (prev.bx + BX_STEP) & BX_MASK,
                       orbit_count=(prev.orbit_count + int(wrap)) & MASK32)
        if ev is None:
            return None
        ev.h = self.cycle
        ev.orbit = int(ev.pos == 0)
        ev.snapshot = bool(ev.orbit and self.commit)
        ev.epoch = self.epoch ^ int(ev.snapshot)
        return ev

    def step(self, i):
        out = {}
        c = self.cycle
        dp = bool(i["aresetn"]) and not self.resync
        out["dp_rst_n"] = int(dp)

        # alignment and frame position
        ev = self.header_event(i, dp)
        aligning = ev is not None and not self.aligned
        out["hdr"] = ev
        out["frame_on"] = int(dp and (self.aligned or aligning))
        if out["frame_on"]:
            frame_ev = ev or self.newest
            out["frame_cycle"] = (c - frame_ev.h) % FRAME
            out["frame_epoch"] = frame_ev.epoch
            if out["frame_cycle"] == 0:
                out["exp_bx"] = frame_ev.bx
                out["exp_orbit"] = frame_ev.orbit
        out["cfg_bank0"] = pack_config(self.banks[0])
        out["cfg_bank1"] = pack_config(self.banks[1])

        # strobes of the events in flight
        out["hist_copy"] = out["peak_start"] = 0
        copy_tags = []
        for e in self.events if dp else []:
            age = c - e.h
            if age == T_COPY - T_HDR:
                out["hist_copy"] = 1
                copy_tags.append(tag(e))
            if age == T_PEAK - T_HDR:
                out["peak_start"] = 1
                out["peak_tag"] = tag(e)
        out["copy_tags"] = copy_tags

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
            addr = i["paddr"] & 0xFFC
            error = not mapped
            if i["pwrite"]:
                error = error or read_only or self.refused(addr, merged)
            latch = dict(write=bool(i["pwrite"]), addr=addr, error=error, staged=staged,
                         data=image, merged=merged, ones=i["pwdata"] & mask,
                         strb=i["pstrb"], wdata=i["pwdata"])

        # ---------------------------------------------------------------------
        # State after the cycle
        # ---------------------------------------------------------------------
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

        # status increments arrive on their own cycles and are added at once
        inc = [(i["stat_align_err"] >> s) & 1 for s in range(NLINK)]
        inc += [(i["stat_proto_err"] >> s) & 1 for s in range(NLINK)]
        inc += [i["stat_no_vtx"], i["stat_vtx_sent"], i["stat_sel_count"]]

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
            elif addr == ADDR["REF_PORT"]:
                self.ref_port = write["merged"] & 0x3
            else:
                name = next(n for n, a in ADDR.items() if a == addr)
                self.staging[name] = write["merged"] & ((1 << FIELD_W[name]) - 1)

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
        if not i["aresetn"] and not presetn:
            self.synced = True

        self.cycle += 1
        return out


# =============================================================================
# Stimulus
# =============================================================================
class Links:
    """Headers of the three links as the ingress input register shows them.

    start is the register cycle of the first header.  The source keeps its
    own orbit: an orbit starts with BX orbit_bx and every event adds 6.
    faults maps an event index to per-link changes: missing, bx (added) and
    orbit (flag toggled).
    """

    def __init__(self, start, orbit_len, orbit_bx, pos=0, count=None):
        self.start = start
        self.orbit_len = orbit_len
        self.orbit_bx = orbit_bx
        self.pos = pos
        self.count = count
        self.faults = {}

    def index(self, cycle):
        if cycle < self.start or (cycle - self.start) % FRAME:
            return None
        n = (cycle - self.start) // FRAME
        if self.count is not None and n >= self.count:
            return None
        return n

    def event_bx(self, n):
        pos = (self.pos + n) % self.orbit_len
        return (self.orbit_bx + BX_STEP * pos) & BX_MASK, int(pos == 0)

    def at(self, cycle):
        n = self.index(cycle)
        if n is None:
            return None
        bx, orbit = self.event_bx(n)
        fault = self.faults.get(n, {})
        valid = orbit_bits = bx_bits = 0
        for s in range(NLINK):
            b = (bx + fault.get("bx", {}).get(s, 0)) & BX_MASK
            o = orbit ^ int(s in fault.get("orbit", ()))
            if s not in fault.get("missing", ()):
                valid |= 1 << s
            orbit_bits |= o << s
            bx_bits |= b << (BX_W * s)
        return valid, orbit_bits, bx_bits


class Harness:
    """Drives every non-APB input each cycle, steps the model and compares."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = PvCtrlModel()
        self.cycle = 0
        self.aresetn = 0
        self.presetn = 0
        self.links = None
        self.noise = 0.0
        self.stat_rate = 0.0
        self.plan = {}
        self.errors = []
        self.compared = 0
        self.hdrs = []
        self.copies = []
        self.peaks = []
        self.frame = []
        self.dp_low = []
        self.done = []
        self.tick = Trigger()
        bus = ApbBus.from_prefix(dut, None, optional_signals=["penable", "pstrb", "pprot",
                                                              "pslverr"])
        self.apb = ApbMaster(bus, dut.clk, timeout_max=64)
        self.apb.return_int = True
        # responses seen by this one are checked by the model only
        bus = ApbBus.from_prefix(dut, None, optional_signals=["penable", "pstrb", "pprot"])
        self.apb_free = ApbMaster(bus, dut.clk, timeout_max=64)
        self.apb_free.return_int = True

    # -------------------------------------------------------------------------
    # Per-cycle inputs
    # -------------------------------------------------------------------------
    def drive(self):
        dut = self.dut
        rng = self.rng
        c = self.cycle
        plan = self.plan.pop(c, {})
        dut.aresetn.value = plan.get("aresetn", self.aresetn)
        dut.presetn.value = plan.get("presetn", self.presetn)

        # Between headers the orbit and BX bits carry junk.  Noise adds stray
        # headers without the orbit flag.
        valid = 0
        orbit = rng.getrandbits(NLINK)
        bx = rng.getrandbits(BX_W * NLINK)
        beat = self.links.at(c) if self.links else None
        if beat:
            valid, orbit, bx = beat
        elif rng.random() < self.noise:
            s = rng.randrange(NLINK)
            valid = 1 << s
            orbit &= ~valid
        dut.hdr_valid.value = plan.get("hdr_valid", valid)
        dut.hdr_orbit.value = plan.get("hdr_orbit", orbit)
        dut.hdr_bx.value = plan.get("hdr_bx", bx)

        rate = self.stat_rate
        stats = dict(stat_align_err=sum(int(rng.random() < rate) << s for s in range(NLINK)),
                     stat_proto_err=sum(int(rng.random() < rate) << s for s in range(NLINK)),
                     stat_no_vtx=int(rng.random() < rate),
                     stat_vtx_sent=int(rng.random() < rate),
                     stat_sel_count=rng.randrange(4) if rng.random() < 4 * rate else 0)
        for name, value in stats.items():
            getattr(dut, name).value = plan.get(name, value)
        for name, value in plan.items():
            if name.startswith("p") and name != "presetn":
                getattr(dut, name).value = value

    # -------------------------------------------------------------------------
    # Sample and compare
    # -------------------------------------------------------------------------
    INPUTS = ["aresetn", "presetn", "psel", "penable", "pwrite", "paddr", "pwdata", "pstrb",
              "hdr_valid", "hdr_orbit", "hdr_bx", "stat_align_err", "stat_proto_err",
              "stat_sel_count", "stat_no_vtx", "stat_vtx_sent"]

    def sample_inputs(self):
        return {n: int(getattr(self.dut, n).value) for n in self.INPUTS}

    def check(self, name, got, want):
        if got != want:
            self.errors.append(f"cycle {self.cycle}: {name} = {got:#x}, expected {want:#x}")

    def compare(self, exp):
        dut = self.dut

        def got(n):
            return int(getattr(dut, n).value)

        self.compared += 1
        for n in ("dp_rst_n", "frame_on", "cfg_bank0", "cfg_bank1", "hist_copy", "peak_start",
                  "pready", "pslverr", "prdata"):
            self.check(n, got(n), exp[n])
        if exp["frame_on"]:
            self.check("frame_cycle", got("frame_cycle"), exp["frame_cycle"])
            self.check("frame_epoch", got("frame_epoch"), exp["frame_epoch"])
            self.frame.append((self.cycle, exp["frame_cycle"]))
            if exp["frame_cycle"] == 0:
                self.check("exp_bx", got("exp_bx"), exp["exp_bx"])
                self.check("exp_orbit", got("exp_orbit"), exp["exp_orbit"])
        if exp["hist_copy"]:
            self.check("copy tag", got("copy_tag"), exp["copy_tags"][0])
            self.copies.append((self.cycle, exp["copy_tags"][0]))
        if exp["peak_start"]:
            self.check("peak_tag", got("peak_tag"), exp["peak_tag"])
            self.peaks.append((self.cycle, exp["peak_tag"]))
        if exp["hdr"] is not None:
            self.hdrs.append((self.cycle, exp["hdr"]))
        if not exp["dp_rst_n"]:
            self.dp_low.append(self.cycle)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await FallingEdge(dut.clk)
            inputs = self.sample_inputs()
            synced = self.model.synced
            self.model.cycle = self.cycle
            exp = self.model.step(inputs)
            if synced:
                self.compare(exp)
                if exp["pready"]:
                    self.done.append((self.cycle, inputs["pwrite"], inputs["paddr"],
                                      exp["pslverr"], exp["prdata"]))
            self.tick.set()
            self.tick = Trigger()

    # -------------------------------------------------------------------------
    # Test helpers
    # -------------------------------------------------------------------------
    async def cycles(self, n=1):
        target = self.cycle + n
        while self.cycle < target:
            await self.tick.wait()

    async def until(self, cycle):
        while self.cycle < cycle:
            await self.tick.wait()

    def script_apb(self, complete, write, addr, data=0, strb=0xF):
        """APB access planned to complete on cycle complete."""
        self.script_hold(complete - 2, complete, write, addr, data, strb)

    def script_hold(self, setup, last, write, addr, data=0, strb=0xF):
        """APB access with its access phase held from setup + 1 to last."""
        base = dict(psel=1, pwrite=int(write), paddr=addr, pwdata=data, pstrb=strb if write else 0)
        self.plan.setdefault(setup, {}).update(base, penable=0)
        for c in range(setup + 1, last + 1):
            self.plan.setdefault(c, {}).update(base, penable=1)
        self.plan.setdefault(last + 1, {}).update(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0,
                                                  pstrb=0)

    def result(self, cycle):
        for c, _, _, err, data in self.done:
            if c == cycle:
                return err, data
        return None

    def event_at(self, cycle):
        for c, ev in self.hdrs:
            if c == cycle:
                return ev
        return None

    def finish(self, min_events=0):
        for e in self.errors[:20]:
            self.dut._log.error(e)
        assert not self.errors, f"{len(self.errors)} mismatches against the model"
        assert self.compared > 0, "nothing compared"
        if min_events:
            assert len(self.hdrs) >= min_events, f"only {len(self.hdrs)} events"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 3125, unit="ps", period_high=1562).start())
    h = Harness(dut, seed)
    for n in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
        getattr(dut, n).value = 0
    cocotb.start_soon(h.run())
    h.aresetn = 0
    h.presetn = 0
    await h.cycles(3)
    h.aresetn = 1
    h.presetn = 1
    await h.cycles(2)
    return h


def next_orbit_start(h, after):
    """Cycle 1 of the first orbit-start event at or after cycle after."""
    m = h.model
    ev = m.newest
    pos, start = ev.pos, ev.h
    olen = m.banks[m.epoch]["ORBIT_LEN"]
    while True:
        pos = 0 if pos + 1 == olen else pos + 1
        start += FRAME
        if pos == 0 and start >= after:
            return start


async def commit_config(h, **items):
    for name, value in items.items():
        await h.apb.write(ADDR[name], value)
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)


async def read_count(h, name):
    return await h.apb.read(count_addr(name))


def tag_fields(word):
    return get(word, "TQV_TAG_EV"), get(word, "TQV_TAG_EPOCH"), get(word, "TQV_TAG_BX")


# =============================================================================
# Tests: schedule and alignment
# =============================================================================
@cocotb.test()
async def test_schedule_offsets(dut):
    """Copy and peak strobes of every aligned event at their cycles with its tag."""
    h = await start(dut, 1)
    src = h.cycle + 20
    # two headers before the orbit start do not align
    h.links = Links(src, 594, 100, pos=592)
    h.noise = 0.05
    await h.until(src + 2 * FRAME - 1)
    assert not h.hdrs and not h.frame, "aligned without an orbit-start header"
    await h.cycles(10 * FRAME)
    align = src + 2 * FRAME
    headers = [c for c, _ in h.hdrs]
    assert headers[0] == align, f"aligned on {headers[0]}, expected {align}"
    assert headers == [align + FRAME * k for k in range(len(headers))]
    assert h.frame[0] == (align, 0), "frame_on and cycle 0 on the aligning cycle"
    assert [f for c, f in h.frame if align <= c < align + FRAME] == list(range(FRAME))

    # cycle 1 of an event is its aligning or header cycle
    want = [c + T_COPY - T_HDR for c in headers if c + T_COPY - T_HDR <= h.cycle]
    assert [c for c, _ in h.copies] == want, f"copy on {h.copies[:3]}, expected {want[:3]}"
    want = [c + T_PEAK - T_HDR for c in headers if c + T_PEAK - T_HDR <= h.cycle]
    assert [c for c, _ in h.peaks] == want, f"peak on {h.peaks[:3]}, expected {want[:3]}"
    for n, (c, t) in enumerate(h.peaks):
        assert tag_fields(t) == (n & 0xFF, 0, (100 + 6 * n) & BX_MASK), f"peak tag of event {n}"
    h.finish(min_events=10)


@cocotb.test()
async def test_alignment_ref_port(dut):
    """Alignment on each REF_PORT value, and only on that link's orbit header."""
    h = await start(dut, 2)
    h.noise = 0.1
    for port in (1, 2, 0):
        await h.apb.write(ADDR["REF_PORT"], port)
        assert await h.apb.read(ADDR["REF_PORT"]) == port
        await h.apb.write(ADDR["CTRL"], CTRL_RESYNC)
        await h.cycles(3)
        c = h.cycle + 5
        others = ((1 << NLINK) - 1) & ~(1 << port)
        # orbit headers on the other links, and a header without the flag on
        # the reference link
        h.plan[c] = dict(hdr_valid=others, hdr_orbit=others)
        h.plan[c + 3] = dict(hdr_valid=1 << port, hdr_orbit=others)
        h.plan[c + 7] = dict(hdr_valid=7, hdr_orbit=others)
        await h.until(c + 10)
        before = len(h.hdrs)
        assert not h.model.aligned
        assert await h.apb.read(ADDR["STATE"]) & 2 == 0

        # the reference link alone aligns, with its own BX
        a = h.cycle + 4
        bx = 0x7FF - port
        h.plan[a] = dict(hdr_valid=1 << port, hdr_orbit=1 << port, hdr_bx=bx << (BX_W * port))
        # a later orbit-start header in mid-frame changes nothing
        h.plan[a + 20] = dict(hdr_valid=7, hdr_orbit=7, hdr_bx=5 * 0x001001001)
        await h.until(a + 2 * FRAME + 2)
        assert [c for c, _ in h.hdrs[before:]] == [a, a + FRAME, a + 2 * FRAME], f"port {port}"
        assert h.hdrs[before][1].bx == bx and h.hdrs[before + 1][1].bx == bx + 6
        assert await h.apb.read(ADDR["STATE"]) & 2 == 2
        assert await h.apb.read(ADDR["EVENT"]) == 2

    # REF_PORT written while aligned takes effect at the next alignment only
    await h.apb.write(ADDR["REF_PORT"], 2)
    n = len(h.hdrs)
    await h.cycles(2 * FRAME)
    assert len(h.hdrs) == n + 2
    h.finish(min_events=9)


@cocotb.test()
async def test_orbit_counters(dut):
    """BX, orbit flag and counters over 4-event orbits and the BX wrap."""
    h = await start(dut, 3)
    await commit_config(h, ORBIT_LEN=4)
    h.links = Links(h.cycle + 10, 4, 4090)
    await h.cycles(14 * FRAME)
    events = [ev for _, ev in h.hdrs]
    assert len(events) >= 12
    for n, ev in enumerate(events):
        assert ev.number == n
        assert ev.bx == (4090 + 6 * (n % 4)) % 4096, f"event {n} bx {ev.bx}"
        assert ev.orbit == int(n % 4 == 0)
        assert ev.orbit_count == n // 4
        assert ev.epoch == 1, "the aligning snapshot flips the epoch"
    assert await h.apb.read(ADDR["ORBIT"]) == events[-1].orbit_count
    assert await h.apb.read(ADDR["EVENT"]) == events[-1].number

    # ORBIT with the cycle before an orbit start, and its cycle 1, as first
    # access cycle
    orbits = h.model.newest.orbit_count
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, False, ADDR["ORBIT"])
    snap2 = next_orbit_start(h, snap + 1)
    h.script_apb(snap2 + 1, False, ADDR["ORBIT"])
    await h.until(snap2 + 3)
    assert h.result(snap) == (0, orbits)
    assert h.result(snap2 + 1) == (0, orbits + 2)
    h.finish(min_events=12)


@cocotb.test()
async def test_silent_source(dut):
    """Counters and strobes run on with the links silent."""
    h = await start(dut, 4)
    await commit_config(h, ORBIT_LEN=5)
    h.links = Links(h.cycle + 6, 5, 3000, count=2)
    await h.cycles(12 * FRAME)
    events = [ev for _, ev in h.hdrs]
    assert len(events) >= 11
    for n, ev in enumerate(events):
        assert ev.bx == (3000 + 6 * (n % 5)) % 4096 and ev.orbit == int(n % 5 == 0)
    assert len(h.peaks) >= 10
    h.finish(min_events=11)


# =============================================================================
# Tests: configuration snapshot
# =============================================================================
@cocotb.test()
async def test_snapshot_on_orbit_start(dut):
    """A commit mid-orbit lands on the next orbit start by the counters."""
    h = await start(dut, 7)
    await commit_config(h, ORBIT_LEN=4)
    f = Links(h.cycle + 4, 4, 0)
    h.links = f
    await h.cycles(FRAME + 30)
    assert h.model.epoch == 1
    bank1 = pack_config(h.model.banks[1])
    await commit_config(h, PT_MIN=0x3FFF, PT_MAX=0x1234, ETA_MAX=0xFFF, WINDOW=4,
                        PEAK_MIN=0xFFFF)
    # the next input header claims an orbit start, which must not snapshot
    n = (h.cycle - f.start) // FRAME + 1
    f.faults[n] = dict(orbit={0, 1, 2})
    snap = next_orbit_start(h, h.cycle + 1)
    await h.until(snap - 1)
    assert h.model.epoch == 1 and int(dut.frame_epoch.value) == 1
    await h.until(snap + 1)
    ev = h.event_at(snap)
    assert ev.snapshot and ev.epoch == 0
    assert int(dut.frame_epoch.value) == 0
    assert int(dut.cfg_bank1.value) == bank1, "bank in use written"
    want = dict(default_config(), PT_MIN=0x3FFF, PT_MAX=0x1234, ETA_MAX=0xFFF, WINDOW=4,
                PEAK_MIN=0xFFFF, ORBIT_LEN=4)
    assert int(dut.cfg_bank0.value) == pack_config(want)
    assert await h.apb.read(ADDR["CTRL"]) == 0
    assert await h.apb.read(ADDR["STATE"]) == 2
    await h.cycles(5 * FRAME)
    assert all(ev.epoch == 0 for c, ev in h.hdrs if c >= snap)
    for c, t in h.peaks:
        event_epoch = 1 if c - (T_PEAK - T_HDR) < snap else 0
        assert tag_fields(t)[1] == event_epoch, f"peak tag epoch on {c}"
    h.finish(min_events=6)


@cocotb.test()
async def test_snapshot_orbit_len(dut):
    """A new orbit length applies from the orbit that takes the snapshot."""
    h = await start(dut, 8)
    await commit_config(h, ORBIT_LEN=5)
    h.links = Links(h.cycle + 4, 5, 40)
    await h.cycles(2 * FRAME)
    await commit_config(h, ORBIT_LEN=7)
    snap = next_orbit_start(h, h.cycle + 1)
    await h.until(snap + 16 * FRAME)
    events = [ev for c, ev in h.hdrs if c >= snap]
    assert [ev.pos for ev in events[:15]] == [0, 1, 2, 3, 4, 5, 6] * 2 + [0]
    assert [ev.bx for ev in events[:8]] == [40, 46, 52, 58, 64, 70, 76, 40]
    h.finish(min_events=16)


@cocotb.test()
async def test_aligning_snapshot(dut):
    """The aligning event snapshots only when COMMIT is set."""
    h = await start(dut, 9)
    await h.apb.write(ADDR["WINDOW"], 2)
    # the source orbit is shorter than ORBIT_LEN, so a resync re-aligns soon
    h.links = Links(h.cycle + 4, 4, 7)
    await h.cycles(FRAME + 4)
    assert not h.hdrs[0][1].snapshot and h.model.epoch == 0
    assert int(dut.cfg_bank0.value) == pack_config(default_config())
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT | CTRL_RESYNC)
    await h.cycles(5 * FRAME)
    ev = [e for _, e in h.hdrs if e.number == 0][-1]
    assert ev.snapshot and ev.epoch == 1 and h.model.commit == 0
    assert get(int(dut.cfg_bank1.value), "TQV_CFG_WIN") == 2
    h.finish(min_events=3)


@cocotb.test()
async def test_snapshot_same_cycle(dut):
    """COMMIT set and clear, and staging writes, completing on the snapshot cycle."""
    h = await start(dut, 10)
    await commit_config(h, ORBIT_LEN=4)
    h.links = Links(h.cycle + 4, 4, 0)
    await h.cycles(2 * FRAME)

    # COMMIT set on the snapshot cycle waits for the next orbit start
    await h.apb.write(ADDR["PEAK_MIN"], 44)
    epoch = h.model.epoch
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, True, ADDR["CTRL"], CTRL_COMMIT)
    await h.until(snap + 2)
    assert h.result(snap) == (0, 0)
    assert not h.event_at(snap).snapshot and h.model.commit == 1
    snap2 = next_orbit_start(h, snap + 1)
    await h.until(snap2 + 1)
    assert h.event_at(snap2).snapshot and h.model.commit == 0
    assert h.model.banks[h.model.epoch]["PEAK_MIN"] == 44 and h.model.epoch != epoch

    # a staging write on the snapshot cycle is refused, on the next accepted
    await h.apb.write(ADDR["PEAK_MIN"], 55)
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, True, ADDR["PEAK_MIN"], 66)
    h.script_apb(snap + 4, True, ADDR["PEAK_MIN"], 77)
    await h.until(snap + 6)
    assert h.result(snap) == (1, 0)
    assert h.result(snap + 4) == (0, 0)
    assert h.model.banks[h.model.epoch]["PEAK_MIN"] == 55
    assert await h.apb.read(ADDR["PEAK_MIN"]) == 77

    # the cycle right after a snapshot takes a staging write
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap + 1, True, ADDR["PT_MIN"], 67)
    await h.until(snap + 3)
    assert h.event_at(snap).snapshot
    assert h.result(snap + 1) == (0, 0)
    assert await h.apb.read(ADDR["PT_MIN"]) == 67

    # a COMMIT clear on the snapshot cycle does not cancel it
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
    epoch = h.model.epoch
    snap = next_orbit_start(h, h.cycle + 10)
    h.script_apb(snap, True, ADDR["CTRL"], 0)
    await h.until(snap + 2)
    assert h.event_at(snap).snapshot and h.model.epoch != epoch
    assert h.model.banks[h.model.epoch]["PEAK_MIN"] == 77

    # STATE read with the cycle before the snapshot, and the snapshot cycle,
    # as first access cycle
    for lead in (1, 0):
        await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
        old = h.model.epoch
        snap = next_orbit_start(h, h.cycle + 10)
        h.script_apb(snap + 1 - lead, False, ADDR["STATE"])
        await h.until(snap + 3)
        want = old if lead else 1 - old
        assert h.result(snap + 1 - lead) == (0, want | 2), f"STATE read {lead} before"

    # EVENT with the cycle before a header, and the header cycle, as first
    # access cycle
    nxt = h.model.newest.h + FRAME
    number = h.model.newest.number
    h.script_apb(nxt, False, ADDR["EVENT"])
    h.script_apb(nxt + FRAME + 1, False, ADDR["EVENT"])
    await h.until(nxt + FRAME + 3)
    assert h.result(nxt) == (0, number)
    assert h.result(nxt + FRAME + 1) == (0, number + 2)
    h.finish(min_events=10)


@cocotb.test()
async def test_rewrite_without_commit(dut):
    """Staging rewritten across orbit starts changes no bank until committed."""
    h = await start(dut, 11)
    await commit_config(h, ORBIT_LEN=4)
    h.links = Links(h.cycle + 4, 4, 0)
    await h.cycles(FRAME)
    banks = (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value))
    for k in range(12):
        await h.apb.write(ADDR["PT_MIN"], 100 + k)
        await h.apb.write(ADDR["ETA_MAX"], 200 + k)
        await h.cycles(40)
    assert (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value)) == banks
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
    snap = next_orbit_start(h, h.cycle + 1)
    await h.until(snap + 2)
    cfg = h.model.banks[h.model.epoch]
    assert cfg["PT_MIN"] == 111 and cfg["ETA_MAX"] == 211
    h.finish(min_events=6)


# =============================================================================
# Tests: registers
# =============================================================================
@cocotb.test()
async def test_register_map(dut):
    """Reset values, read-back, byte strobes and read-only values."""
    h = await start(dut, 12)
    apb = h.apb
    for name, (offset, _, reset) in REG.items():
        assert await apb.read(offset) == reset, name
    for name in COUNTERS:
        assert await read_count(h, name) == 0
    rng = random.Random(12)
    for name in STAGING:
        for _ in range(3):
            value = rng.getrandbits(32)
            if name == "ORBIT_LEN":
                value |= 4
            if name == "WINDOW":
                value = (value & ~7) | rng.randrange(1, 5)
            await apb.write(ADDR[name], value)
            assert await apb.read(ADDR[name]) == value & ((1 << FIELD_W[name]) - 1), name
    # paddr[1:0] is ignored
    await apb.write(ADDR["PEAK_MIN"] | 3, 0x1234)
    assert await apb.read(ADDR["PEAK_MIN"] | 1) == 0x1234
    # byte strobes
    await apb.write(ADDR["ETA_MAX"], 0x0155)
    await apb.write(ADDR["ETA_MAX"], 0x0A00, strb=0x2)
    assert await apb.read(ADDR["ETA_MAX"]) == 0xA55
    await apb.write(ADDR["ETA_MAX"], 0x07AA, strb=0x1)
    assert await apb.read(ADDR["ETA_MAX"]) == 0xAAA
    await apb.write(ADDR["ETA_MAX"], 0xFFFF, strb=0xC)
    assert await apb.read(ADDR["ETA_MAX"]) == 0xAAA
    # CTRL command bits read 0, COMMIT reads back
    await apb.write(ADDR["CTRL"], CTRL_COMMIT | CTRL_CLEAR)
    assert await apb.read(ADDR["CTRL"]) == CTRL_COMMIT
    await apb.write(ADDR["CTRL"], 0, strb=0xE)
    assert await apb.read(ADDR["CTRL"]) == CTRL_COMMIT, "CTRL byte 0 not selected"
    await apb.write(ADDR["CTRL"], 0)
    assert await apb.read(ADDR["CTRL"]) == 0
    await apb.write(ADDR["REF_PORT"], 0xFFFFFF02)
    assert await apb.read(ADDR["REF_PORT"]) == 2
    await h.cycles(4)
    h.finish()


@cocotb.test()
async def test_refusals(dut):
    """Every pslverr case, and a refused write changes nothing."""
    h = await start(dut, 13)
    apb = h.apb
    for name in ("ID", "LATENCY", "STATE", "EVENT", "ORBIT", "VERSION"):
        offset, _, reset = REG[name]
        await apb.write(offset, ~reset & MASK32, error_expected=True)
        assert await apb.read(offset) == reset, name
    for offset in (0x024, 0x0FC, 0x118, 0x1FC, 0x224, 0x300, 0xFFC):
        assert await apb.read(offset, error_expected=True) == 0
        await apb.write(offset, MASK32, error_expected=True)

    # limits apply to the field after the byte strobes
    for w in (1, 2, 3, 4):
        await apb.write(ADDR["WINDOW"], w)
    for w in (0, 5, 6, 7):
        await apb.write(ADDR["WINDOW"], w, error_expected=True)
    await apb.write(ADDR["WINDOW"], 0x08, error_expected=True)
    await apb.write(ADDR["WINDOW"], 0x109)
    await apb.write(ADDR["WINDOW"], 0x00, strb=0x2)
    await apb.write(ADDR["WINDOW"], 0x05, strb=0x2)
    assert await apb.read(ADDR["WINDOW"]) == 1
    await apb.write(ADDR["ORBIT_LEN"], 4)
    await apb.write(ADDR["ORBIT_LEN"], 3, error_expected=True)
    await apb.write(ADDR["ORBIT_LEN"], 0x400, error_expected=True)
    await apb.write(ADDR["ORBIT_LEN"], 0x103)
    await apb.write(ADDR["ORBIT_LEN"], 0, strb=0x2, error_expected=True)
    await apb.write(ADDR["ORBIT_LEN"], 0x0300, strb=0x2)
    assert await apb.read(ADDR["ORBIT_LEN"]) == 0x303
    await apb.write(ADDR["REF_PORT"], 1)
    await apb.write(ADDR["REF_PORT"], 3, error_expected=True)
    await apb.write(ADDR["REF_PORT"], 0x7, error_expected=True)
    await apb.write(ADDR["REF_PORT"], 0x300, strb=0x2)
    await apb.write(ADDR["REF_PORT"], 0x4)
    assert await apb.read(ADDR["REF_PORT"]) == 0
    await apb.write(ADDR["REF_PORT"], 0x6, strb=0x1)
    assert await apb.read(ADDR["REF_PORT"]) == 2

    # staging refused while COMMIT is set, accepted after a cancel; no
    # header arrives, so nothing clears COMMIT
    await apb.write(ADDR["CTRL"], CTRL_COMMIT)
    for name in STAGING:
        before = await apb.read(ADDR[name])
        await apb.write(ADDR[name], before ^ 1, error_expected=True)
        assert await apb.read(ADDR[name]) == before, name
    await apb.write(ADDR["ERR"], 1)
    await apb.write(count_addr("TRK_SEL"), 1)
    await apb.write(ADDR["REF_PORT"], 1)
    await apb.write(ADDR["CTRL"], 0)
    await apb.write(ADDR["PT_MIN"], 9)
    assert await apb.read(ADDR["PT_MIN"]) == 9
    await h.cycles(4)
    h.finish()


@cocotb.test()
async def test_apb_timing(dut):
    """One wait state, prdata only on the completing read cycle."""
    h = await start(dut, 14)
    t = h.cycle + 6
    h.script_apb(t, False, ADDR["ID"])
    h.script_apb(t + 3, True, ADDR["PT_MIN"], 0x33)
    h.script_apb(t + 6, False, ADDR["PT_MIN"])
    # a setup phase held for three cycles
    h.script_apb(t + 12, False, ADDR["VERSION"])
    for c in (t + 8, t + 9):
        h.plan[c] = dict(psel=1, penable=0, pwrite=0, paddr=ADDR["VERSION"], pwdata=0, pstrb=0)
    h.script_apb(t + 15, False, ADDR["LATENCY"])
    await h.until(t + 17)
    assert [c for c, *_ in h.done] == [t, t + 3, t + 6, t + 12, t + 15]
    assert h.result(t) == (0, REG["ID"][2])
    assert h.result(t + 3) == (0, 0)
    assert h.result(t + 6) == (0, 0x33)
    assert h.result(t + 12) == (0, REG["VERSION"][2])
    assert h.result(t + 15) == (0, LATENCY)
    h.finish()


# =============================================================================
# Tests: status counters
# =============================================================================
@cocotb.test()
async def test_counters_increment(dut):
    """Every counter adds its input on arrival, and its ERR bit follows."""
    h = await start(dut, 15)
    c = h.cycle + 4
    for k in range(NLINK):
        h.plan[c + k] = dict(stat_align_err=1 << k, stat_proto_err=(1 << k) | 1)
    h.plan[c + 5] = dict(stat_no_vtx=1, stat_vtx_sent=1, stat_sel_count=3)
    h.plan[c + 6] = dict(stat_vtx_sent=1, stat_sel_count=2)
    h.plan[c + 7] = dict(stat_sel_count=0)
    await h.until(c + 9)
    want = [1, 1, 1, 3, 1, 1, 1, 2, 5]
    for name, value in zip(COUNTERS, want):
        assert await read_count(h, name) == value, name
    assert await h.apb.read(ADDR["ERR"]) == (1 << NCOUNT) - 1
    await h.apb.write(ADDR["ERR"], bit("TRK_SEL"), strb=0x1)
    assert await h.apb.read(ADDR["ERR"]) == (1 << NCOUNT) - 1, "bit 8 lies in byte 1"
    await h.apb.write(ADDR["ERR"], bit("TRK_SEL") | bit("NO_VTX"), strb=0x2)
    assert await h.apb.read(ADDR["ERR"]) == (1 << NCOUNT) - 1 - bit("TRK_SEL")
    await h.apb.write(ADDR["CTRL"], CTRL_CLEAR)
    assert await h.apb.read(ADDR["ERR"]) == 0
    for name in COUNTERS:
        assert await read_count(h, name) == 0
    h.finish()


@cocotb.test()
async def test_counter_same_cycle(dut):
    """Read, clear, ERR clear and CTRL.CLEAR meeting increments."""
    h = await start(dut, 16)
    c = h.cycle + 10
    for k in range(5):
        h.plan[c + k] = dict(stat_proto_err=0b001)
    h.plan[c + 1] = dict(stat_proto_err=0b011)
    await h.until(c + 8)
    assert await read_count(h, "PROTO_TRK0") == 5
    assert await read_count(h, "PROTO_TRK1") == 1

    t = h.cycle + 10
    # clear meeting an increment leaves the increment
    h.script_apb(t, True, count_addr("PROTO_TRK0"), 1)
    h.plan.setdefault(t, {}).update(stat_proto_err=0b001)
    # a read whose first access cycle meets an increment returns the old value
    h.script_apb(t + 4, False, count_addr("PROTO_TRK1"))
    h.plan.setdefault(t + 3, {}).update(stat_proto_err=0b010)
    # the increment one cycle earlier is seen
    h.script_apb(t + 8, False, count_addr("PROTO_TRK1"))
    h.plan.setdefault(t + 6, {}).update(stat_proto_err=0b010)
    h.script_apb(t + 12, False, count_addr("PROTO_TRK0"))
    # ERR set meeting its clear stays set
    h.script_apb(t + 16, True, ADDR["ERR"], bit("PROTO_TRK2") | bit("PROTO_TRK1"))
    h.plan.setdefault(t + 16, {}).update(stat_proto_err=0b100)
    h.script_apb(t + 20, False, ADDR["ERR"])
    # CTRL.CLEAR meeting an increment of two selected tracks
    h.script_apb(t + 24, True, ADDR["CTRL"], CTRL_CLEAR)
    h.plan.setdefault(t + 24, {}).update(stat_proto_err=0b100, stat_sel_count=2)
    await h.until(t + 28)
    assert h.result(t) == (0, 0)
    assert h.result(t + 4) == (0, 1)
    assert h.result(t + 8) == (0, 3)
    assert h.result(t + 12) == (0, 1)
    assert h.result(t + 20) == (0, bit("PROTO_TRK0") | bit("PROTO_TRK2"))
    assert await read_count(h, "PROTO_TRK0") == 0
    assert await read_count(h, "PROTO_TRK1") == 0
    assert await read_count(h, "PROTO_TRK2") == 1
    assert await read_count(h, "TRK_SEL") == 2
    assert await h.apb.read(ADDR["ERR"]) == bit("PROTO_TRK2") | bit("TRK_SEL")
    # a write with bit 0 clear, or byte 0 not selected, does not clear
    await h.apb.write(count_addr("PROTO_TRK2"), 0xFFFFFFFE)
    await h.apb.write(count_addr("PROTO_TRK2"), 1, strb=0xE)
    assert await read_count(h, "PROTO_TRK2") == 1
    h.finish()


# =============================================================================
# Tests: resets
# =============================================================================
@cocotb.test()
async def test_aresetn_alone(dut):
    """aresetn mid-event keeps registers, banks and status, then re-aligns."""
    h = await start(dut, 20)
    await commit_config(h, ORBIT_LEN=5, WINDOW=1)
    h.links = Links(h.cycle + 3, 5, 10)
    h.stat_rate = 0.05
    await h.cycles(4 * FRAME + 17)
    await h.apb.write(ADDR["PT_MIN"], 33)
    banks = (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value), h.model.epoch)
    h.stat_rate = 0.0
    low = h.cycle + 1
    h.aresetn = 0
    # an access completing while aresetn is low
    h.script_apb(low + 2, False, ADDR["PT_MIN"])
    await h.until(low + 3)
    counts = list(h.model.counts)
    h.aresetn = 1
    # a header on the first cycle after the reset aligns at once
    first = h.cycle + 1
    h.links = Links(first, 5, 6)
    # and an access whose setup is on that cycle
    h.script_apb(first + 2, False, ADDR["STATE"])
    await h.until(first)
    assert h.result(low + 2) == (0, 33)
    assert h.dp_low[-1] == first - 1
    assert not [c for c, _ in h.copies + h.peaks if low <= c < first + T_COPY - T_HDR]
    await h.until(first + 2)
    assert h.hdrs[-1][0] == first and h.hdrs[-1][1].number == 0 and h.hdrs[-1][1].bx == 6
    await h.until(first + 3)
    assert h.result(first + 2) == (0, banks[2] | 2)
    assert (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value), h.model.epoch) == banks
    assert h.model.counts == counts
    assert await h.apb.read(ADDR["PT_MIN"]) == 33
    assert await h.apb.read(ADDR["EVENT"]) == 0
    await h.cycles(5 * FRAME)
    assert await h.apb.read(ADDR["ORBIT"]) == 1
    h.finish(min_events=6)


@cocotb.test()
async def test_aresetn_mid_schedule(dut):
    """aresetn between an event's copy and peak strobes stops both events."""
    h = await start(dut, 21)
    h.links = Links(h.cycle + 3, 594, 0)
    await h.cycles(2 * FRAME)
    first = h.hdrs[0][0]
    copy_at = first + 2 * FRAME + T_COPY - T_HDR
    h.plan[copy_at] = dict(aresetn=0)
    await h.until(copy_at + 4 * FRAME)
    assert [c for c, _ in h.copies] == [first + T_COPY - T_HDR, first + FRAME + T_COPY - T_HDR]
    assert [c for c, _ in h.peaks] == [first + T_PEAK - T_HDR, first + FRAME + T_PEAK - T_HDR]
    h.finish()


@cocotb.test()
async def test_aresetn_on_header_cycle(dut):
    """aresetn low on a header cycle: no event, EVENT cleared after it."""
    h = await start(dut, 22)
    h.links = Links(h.cycle + 3, 594, 0)
    await h.cycles(3 * FRAME)
    nxt = h.model.newest.h + FRAME
    number = h.model.newest.number
    h.plan[nxt] = dict(aresetn=0)
    h.script_apb(nxt + 1, False, ADDR["EVENT"])
    h.script_apb(nxt + 4, False, ADDR["EVENT"])
    await h.until(nxt + 5)
    assert h.event_at(nxt) is None
    assert h.result(nxt + 1) == (0, number)
    assert h.result(nxt + 4) == (0, 0)
    assert await h.apb.read(ADDR["STATE"]) & 2 == 0
    h.finish()


@cocotb.test()
async def test_presetn_alone(dut):
    """presetn mid-traffic resets registers and status, the datapath runs on."""
    h = await start(dut, 23)
    await h.apb.write(ADDR["PT_MIN"], 0x55)
    await h.apb.write(ADDR["REF_PORT"], 2)
    await commit_config(h, ORBIT_LEN=4)
    h.links = Links(h.cycle + 4, 4, 0)
    h.stat_rate = 0.05
    await h.cycles(3 * FRAME)
    await h.apb.write(ADDR["PEAK_MIN"], 99)
    await h.apb.write(ADDR["CTRL"], CTRL_COMMIT)
    banks = (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value))
    epoch = h.model.epoch
    before = len(h.hdrs)
    h.presetn = 0
    await h.cycles(2)
    assert int(dut.pready.value) == 0
    await h.cycles(3)
    h.presetn = 1
    h.stat_rate = 0.0
    # setup on the first cycle after presetn, completing two cycles later
    first = h.cycle + 1
    h.script_apb(first + 2, False, ADDR["PEAK_MIN"])
    await h.until(first + 3)
    assert h.result(first + 2) == (0, REG["PEAK_MIN"][2])
    assert await h.apb.read(ADDR["PT_MIN"]) == REG["PT_MIN"][2]
    assert await h.apb.read(ADDR["REF_PORT"]) == 0
    assert await h.apb.read(ADDR["CTRL"]) == 0
    assert await h.apb.read(ADDR["ERR"]) == 0
    assert await read_count(h, "TRK_SEL") == 0
    assert (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value)) == banks
    assert h.model.epoch == epoch

    # presetn on the completing cycle holds pready low, the access completes
    # after the reset
    t = h.cycle + 6
    h.script_hold(t - 2, t + 4, False, ADDR["LATENCY"])
    for c in range(t, t + 3):
        h.plan.setdefault(c, {}).update(presetn=0)
    await h.until(t + 6)
    assert h.result(t) is None and h.result(t + 4) == (0, LATENCY)
    await h.cycles(5 * FRAME)
    assert len(h.hdrs) >= before + 5
    assert h.model.epoch == epoch, "snapshot without COMMIT"
    h.finish(min_events=6)


@cocotb.test()
async def test_snapshot_on_presetn(dut):
    """A snapshot due on the first cycle of presetn is still taken."""
    h = await start(dut, 24)
    await commit_config(h, ORBIT_LEN=4)
    h.links = Links(h.cycle + 4, 4, 0)
    await h.cycles(2 * FRAME)
    await commit_config(h, ETA_MAX=300)
    epoch = h.model.epoch
    snap = next_orbit_start(h, h.cycle + 10)
    h.plan[snap] = dict(presetn=0)
    h.plan[snap + 1] = dict(presetn=0)
    await h.until(snap + 3)
    assert h.event_at(snap).snapshot and h.model.epoch != epoch
    assert h.model.banks[h.model.epoch]["ETA_MAX"] == 300
    assert await h.apb.read(ADDR["CTRL"]) == 0
    assert await h.apb.read(ADDR["ETA_MAX"]) == REG["ETA_MAX"][2]
    h.finish()


@cocotb.test()
async def test_both_resets(dut):
    """Both resets together restore the default banks and epoch 0."""
    h = await start(dut, 25)
    await commit_config(h, ORBIT_LEN=4, PT_MIN=77)
    h.links = Links(h.cycle + 4, 4, 0)
    await h.cycles(2 * FRAME)
    assert h.model.epoch == 1
    h.links = None
    h.aresetn = 0
    h.presetn = 0
    await h.cycles(2)
    h.aresetn = 1
    h.presetn = 1
    await h.cycles(2)
    d = pack_config(default_config())
    assert (int(dut.cfg_bank0.value), int(dut.cfg_bank1.value)) == (d, d)
    assert await h.apb.read(ADDR["STATE"]) == 0
    h.links = Links(h.cycle + 2, 4, 0)
    await h.cycles(2 * FRAME)
    h.finish()


@cocotb.test()
async def test_resync(dut):
    """CTRL.RESYNC holds the datapath in reset one cycle, then re-aligns."""
    h = await start(dut, 26)
    await commit_config(h, ORBIT_LEN=4)
    h.links = Links(h.cycle + 9, 4, 200)
    await h.cycles(3 * FRAME + 30)
    t = h.cycle + 4
    h.script_apb(t, True, ADDR["CTRL"], CTRL_RESYNC | CTRL_COMMIT)
    await h.until(t + 3)
    assert [c for c in h.dp_low if c > t - 10] == [t + 1]
    assert not h.model.aligned
    assert await h.apb.read(ADDR["CTRL"]) == CTRL_COMMIT
    before = len(h.hdrs)
    await h.cycles(6 * FRAME)
    after = [c for c, _ in h.hdrs[before:]]
    assert after and after == [after[0] + FRAME * k for k in range(len(after))]
    assert h.hdrs[before][1].snapshot, "the aligning event takes the pending snapshot"
    assert not [c for c, _ in h.peaks if t + 1 <= c < after[0] + T_PEAK - T_HDR]
    h.finish(min_events=6)


@cocotb.test()
async def test_random_traffic(dut):
    """Random registers, commits, resets, links and status against the model."""
    h = await start(dut, 27)
    rng = random.Random(27)
    await commit_config(h, ORBIT_LEN=4)
    f = Links(h.cycle + 4, 4, rng.randrange(4096))
    for n in range(200):
        if rng.random() < 0.3:
            s = rng.randrange(3)
            kind = rng.choice(["missing", "bx", "orbit"])
            f.faults[n] = {kind: {"missing": {s}, "bx": {s: 6}, "orbit": {s}}[kind]}
    h.links = f
    h.noise = 0.05
    h.stat_rate = 0.1
    apb = h.apb_free
    await h.cycles(2)
    addrs = [REG[n][0] for n in REG] + [count_addr(n) for n in COUNTERS] + [0x024, 0x800]
    for step in range(300):
        what = rng.random()
        addr = rng.choice(addrs)
        if what < 0.45:
            await apb.read(addr)
        elif what < 0.9:
            value = rng.getrandbits(32)
            if addr == ADDR["CTRL"]:
                value &= CTRL_COMMIT | CTRL_CLEAR if rng.random() < 0.9 else 7
            if addr == ADDR["ORBIT_LEN"]:
                value = rng.randrange(2, 7)
            if addr == ADDR["WINDOW"]:
                value = rng.randrange(8)
            if addr == ADDR["REF_PORT"]:
                value = rng.randrange(4)
            await apb.write(addr, value, strb=rng.randrange(16))
        elif what < 0.95:
            await h.cycles(rng.randrange(1, 80))
        else:
            which = rng.randrange(3)
            if which != 1:
                h.aresetn = 0
            if which != 0:
                h.presetn = 0
            await h.cycles(rng.randrange(1, 4))
            h.aresetn = 1
            h.presetn = 1
    await h.cycles(4 * FRAME)
    h.finish(min_events=10)


if __name__ == "__main__":
    sources = tqrun.read_filelist(tqrun.RTL / "tq_pv_ctrl.f")
    sources.append(str(tqrun.ROOT / "dv" / "sva" / "tq_pv_ctrl_chk.sv"))
    tqrun.run_bench("pv_ctrl", "tq_pv_ctrl", sources, "tb_pv_ctrl", HERE)
