# =============================================================================
# ctrl_model.py : cycle reference of tq_ctrl from its specification
# =============================================================================
import copy
import pathlib
import re
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE.parents[2] / "scripts"))
from common import tqrun  # noqa: E402
import gen_regs  # noqa: E402

MASK32 = 0xFFFFFFFF


# =============================================================================
# Shared definitions
# =============================================================================
def _literal(text):
    text = text.strip()
    neg = False
    while text.startswith("(") and text.endswith(")"):
        text = text[1:-1].strip()
    if text.startswith("-"):
        neg, text = True, text[1:].strip()
    m = re.fullmatch(r"(\d+)'s?d(\d+)", text)
    if m:
        width, value = int(m.group(1)), int(m.group(2))
        value = -value if neg else value
        return value & ((1 << width) - 1)
    m = re.fullmatch(r"\d+", text)
    if m:
        return -int(text) if neg else int(text)
    return None


def read_defines():
    values, ranges = {}, {}
    for path in (tqrun.RTL / "tq_defs.vh", tqrun.RTL / "tq_cdf_defaults.vh",
                 tqrun.RTL / "tq_cdf_defaults.vh"):
        if not path.exists():
            continue
        for name, body in re.findall(r"^`define\s+(TQ_\w+)\s+(.*?)\s*$", path.read_text(), re.M):
            m = re.fullmatch(r"(\d+):(\d+)", body)
            if m:
                ranges[name] = (int(m.group(1)), int(m.group(2)))
                continue
            value = _literal(body)
            if value is not None:
                values[name] = value
    return values, ranges


D, R = read_defines()
FRAME = D["TQ_FRAME"]
REGION_CYC = D["TQ_REGION_CYC"]
NREG = D["TQ_NREG"]
NPORT = D["TQ_NPORT"]
BX_W = D["TQ_BX_W"]
T_HDR = D["TQ_T_ING_HDR"]
T_OUT_HDR = D["TQ_T_OUT_HDR_REQ"]
CONE_MAX = D["TQ_MARGIN"]
ORBIT_MIN = D["TQ_ORBIT_LEN_MIN"]
RES_N = D["TQ_RES_N"]
CDF_N = D["TQ_CDF_N"]
RES_LO, RES_EW = D["TQ_CFG_RES_LO"], D["TQ_RES_EW"]
CDF_LO, CDF_EW = D["TQ_CFG_CDF_LO"], D["TQ_CDF_EW"]

# strobe name, event cycle of region 0, regions, region signal, tag signal
STROBES = [
    ("rb_rd", D["TQ_T_RB_RD"], NREG, "rb_rd_region", "rb_rd_tag"),
    ("link_start", D["TQ_T_LINK_IN"], NREG, "link_region", "link_tag"),
    ("vtx_freeze", D["TQ_T_VTX_FREEZE"], 1, None, "vtx_freeze_tag"),
    ("vtx_start", D["TQ_T_VTX_IN"], NREG, "vtx_region", "vtx_tag"),
    ("vtx_rel", D["TQ_T_VTX_REL"], NREG, "vtx_rel_region", "vtx_rel_tag"),
    ("puppi_start", D["TQ_T_PUPPI_IN"], NREG, "puppi_region", "puppi_tag"),
    ("out_start", D["TQ_T_OUT_IN"], NREG, "out_region", "out_tag"),
]

# configuration items and their default values
ITEMS = ["PHI_CTR", "R_HAD", "R_EM", "R_MU", "R_PMIN", "R_PMAX", "EM_THR", "Z0_WIN", "Z0_DEF",
         "ETA_FWD", "C_MED", "C_IRMS", "C_PTCUT", "F_MED", "F_IRMS", "F_PTCUT", "ORBIT_LEN"]


def item_width(name):
    hi, lo = R["TQ_CFG_" + name]
    return hi - lo + 1


def default_config():
    cfg = {}
    for name in ITEMS:
        key = "TQ_ORBIT_LEN_DEF" if name == "ORBIT_LEN" else "TQ_DEF_" + name
        cfg[name] = D[key] & ((1 << item_width(name)) - 1)
    cfg["RES"] = [D["TQ_DEF_RES_BASE"] + D["TQ_DEF_RES_STEP"] * i for i in range(RES_N)]
    cfg["CDF"] = [D[f"TQ_DEF_CDF_{i}"] for i in range(CDF_N)]
    return cfg


def pack_config(cfg):
    word = 0
    for name in ITEMS:
        lo = R["TQ_CFG_" + name][1]
        word |= cfg[name] << lo
    for i, value in enumerate(cfg["RES"]):
        word |= value << (RES_LO + i * RES_EW)
    for i, value in enumerate(cfg["CDF"]):
        word |= value << (CDF_LO + i * CDF_EW)
    return word


def limits_ok(cfg):
    had, em, mu = cfg["R_HAD"], cfg["R_EM"], cfg["R_MU"]
    return (2 * had <= CONE_MAX and had + 2 * mu <= CONE_MAX and had + 3 * em <= CONE_MAX
            and had + 2 * em + 2 * mu <= CONE_MAX and cfg["R_PMAX"] <= CONE_MAX
            and 1 <= cfg["R_PMIN"] <= cfg["R_PMAX"] and cfg["ORBIT_LEN"] >= ORBIT_MIN)


# =============================================================================
# Register map, from the same table as the C header
# =============================================================================
REG = {name: offset for name, offset, *_ in gen_regs.REGISTERS}
FIELDS = {name: fields for name, _, _, _, _, fields in gen_regs.REGISTERS}
ACCESS = {offset: access for _, offset, access, *_ in gen_regs.REGISTERS}
ARRAY = {name: (base, count) for name, base, count, *_ in gen_regs.ARRAYS}
COUNTERS = [name for name, _ in gen_regs.COUNTERS]
STAT_N = len(COUNTERS)


def reg_items(name):
    """Staging register name -> list of (item, lsb, width)."""
    out = []
    for field, lsb, width, _, _ in FIELDS[name]:
        if name in ("CONE_LINK", "CONE_PUPPI"):
            item = field
        else:
            item = name
        out.append((item, lsb, width))
    return out


STAGING = [name for name, _, access, *_ in gen_regs.REGISTERS if access == "ST"]


def decode(addr):
    """Word address -> (kind, detail)."""
    addr &= ~3
    for name, offset in REG.items():
        if addr == offset:
            return ("reg", name)
    for name, (base, count) in ARRAY.items():
        if base <= addr < base + 4 * count:
            return (name, (addr - base) // 4)
    return ("none", None)


class Event:
    def __init__(self, **kw):
        self.__dict__.update(kw)


# =============================================================================
# Cycle model
# =============================================================================
class CtrlModel:
    """One step per clock cycle: outputs of the cycle, then the state after it."""

    def __init__(self):
        self.synced = False
        self.cycle = 0
        self.resync = False
        self.aligned = False
        self.events = []
        self.epoch = 0
        self.banks = [default_config(), default_config()]
        self.reset_apb_side()
        self.ready = False
        self.latch = None
        self.opening = None

    def reset_apb_side(self):
        self.staging = default_config()
        self.commit = 0
        self.ref_port = 0
        self.counts = [0] * STAT_N
        self.sticky = 0
        self.resync_next = False

    # -------------------------------------------------------------------------
    # Register read image
    # -------------------------------------------------------------------------
    def newest(self):
        live = self.events + ([self.opening] if self.opening else [])
        return live[-1] if live else None

    def read_image(self, addr):
        """(mapped, read_only, staged, value)"""
        kind, what = decode(addr)
        if kind == "RES":
            return True, False, True, self.staging["RES"][what]
        if kind == "CDF":
            return True, False, True, self.staging["CDF"][what]
        if kind == "COUNT":
            return True, False, False, self.counts[what]
        if kind == "none":
            return False, False, False, 0
        name = what
        newest = self.newest()
        if name == "ID":
            return True, True, False, gen_regs.ID_VALUE
        if name == "LATENCY":
            return True, True, False, gen_regs.LATENCY
        if name == "VERSION":
            return True, True, False, gen_regs.VERSION_VALUE
        if name == "CTRL":
            return True, False, False, self.commit
        if name == "REF_PORT":
            return True, False, False, self.ref_port
        if name == "STATE":
            epoch = newest.epoch if newest else self.epoch
            return True, True, False, epoch | (int(self.aligned) << 1)
        if name == "EVENT":
            return True, True, False, newest.evnum if newest else 0
        if name == "ORBIT":
            return True, True, False, newest.orbit_count if newest else 0
        if name == "ERR":
            return True, False, False, self.sticky
        value = 0
        for item, lsb, width in reg_items(name):
            value |= (self.staging[item] & ((1 << width) - 1)) << lsb
        return True, False, True, value

    def staged_after(self, addr, merged):
        """Staging copy as it would stand after a write of merged."""
        cfg = copy.deepcopy(self.staging)
        kind, what = decode(addr)
        if kind == "RES":
            cfg["RES"][what] = merged & ((1 << RES_EW) - 1)
        elif kind == "CDF":
            cfg["CDF"][what] = merged & ((1 << CDF_EW) - 1)
        elif kind == "reg" and what in STAGING:
            for item, lsb, width in reg_items(what):
                cfg[item] = (merged >> lsb) & ((1 << width) - 1)
        return cfg

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def step(self, i):
        out = {}
        dp = i["aresetn"] and not self.resync
        out["dp_rst_n"] = int(dp)

        # event start
        ref = self.ref_port
        align = (dp and not self.aligned and (i["hdr_valid"] >> ref) & 1
                 and (i["hdr_orbit"] >> ref) & 1)
        ev = None
        if align:
            bx = (i["hdr_bx"] >> (ref * BX_W)) & ((1 << BX_W) - 1)
            ev = Event(start=self.cycle, evnum=0, bx=bx, orbit=1, pos=0, orbit_bx=bx,
                       orbit_count=0)
        elif dp and self.aligned and self.events and self.cycle == self.events[-1].start + FRAME:
            prev = self.events[-1]
            wrap = prev.pos + 1 >= self.banks[self.epoch]["ORBIT_LEN"]
            ev = Event(start=self.cycle, evnum=(prev.evnum + 1) & MASK32,
                       pos=0 if wrap else prev.pos + 1,
                       bx=prev.orbit_bx if wrap else (prev.bx + 6) % (1 << BX_W),
                       orbit=int(wrap), orbit_bx=prev.orbit_bx,
                       orbit_count=(prev.orbit_count + int(wrap)) & MASK32)
        snapshot = False
        if ev is not None:
            snapshot = bool(ev.orbit and self.commit)
            ev.epoch = self.epoch ^ int(snapshot)
            ev.tag = (ev.epoch << 8) | (ev.evnum & 0xFF)
            ev.link_err = ev.trunc = ev.miss = ev.z0 = 0
        out["ing_hdr"] = int(ev is not None)
        out["ing_run"] = int(dp and (self.aligned or align))
        if ev is not None:
            out["ing_tag"] = ev.tag
            out["ing_bx_exp"] = ev.bx
            out["ing_orbit_exp"] = ev.orbit
        out["new_event"] = ev
        self.opening = ev

        # strobes
        live = self.events + ([ev] if ev else [])
        for name, time, regions, region_sig, tag_sig in STROBES:
            out[name] = 0
            if not dp:
                continue
            for e in live:
                offset = self.cycle - e.start + T_HDR - time
                if offset >= 0 and offset % REGION_CYC == 0 and offset // REGION_CYC < regions:
                    out[name] = 1
                    out[tag_sig] = e.tag
                    if region_sig:
                        out[region_sig] = offset // REGION_CYC
        out["out_hdr_valid"] = 0
        if dp:
            for e in live:
                if self.cycle - e.start + T_HDR == T_OUT_HDR:
                    out["out_hdr_valid"] = 1
                    out["out_hdr_word"] = (e.bx | e.orbit << 12 | e.miss << 13 | e.trunc << 14
                                           | e.link_err << 15 | e.epoch << 16 | e.z0 << 17
                                           | e.evnum << 32)
        out["cfg_bank0"] = pack_config(self.banks[0])
        out["cfg_bank1"] = pack_config(self.banks[1])

        # APB completion
        presetn = i["presetn"]
        pready = self.ready and presetn
        out["pready"] = int(pready)
        out["pslverr"] = 0
        out["prdata"] = 0
        write = None
        if pready:
            fail = self.latch["error"] or (i["pwrite"] and self.latch["staged"] and self.commit)
            out["pslverr"] = int(bool(fail))
            if not i["pwrite"]:
                out["prdata"] = self.latch["data"]
            elif not fail:
                write = (i["paddr"], i["pwdata"], i["pstrb"], self.latch["merged"])
        first = i["psel"] and i["penable"] and not self.ready
        latch = None
        if first:
            mapped, read_only, staged, image = self.read_image(i["paddr"])
            mask = sum(0xFF << (8 * b) for b in range(4) if (i["pstrb"] >> b) & 1)
            merged = (image & ~mask & MASK32) | (i["pwdata"] & mask)
            error = not mapped
            if i["pwrite"]:
                error = error or read_only
                if staged and not limits_ok(self.staged_after(i["paddr"], merged)):
                    error = True
            latch = dict(error=error, staged=staged, data=image, merged=merged)

        # ---------------------------------------------------------------------
        # state after the cycle
        # ---------------------------------------------------------------------
        if dp:
            if ev is not None:
                self.events.append(ev)
                self.aligned = True
        else:
            self.events = []
            self.aligned = False
        self.events = [e for e in self.events if e.start + T_OUT_HDR + FRAME >= self.cycle]

        # unit status
        for e in self.events:
            if i["ing_evt_valid"] and (i["ing_evt_tag"] & 0xFF) == (e.tag & 0xFF):
                e.link_err = i["ing_evt_link_err"]
                e.trunc = int(any(i["drop"]))
            if i["vtx_frz_valid"] and (i["vtx_frz_tag"] & 0xFF) == (e.tag & 0xFF):
                e.miss = i["vtx_frz_missing"]
                e.z0 = i["vtx_frz_z0"]

        if snapshot:
            self.banks[1 - self.epoch] = copy.deepcopy(self.staging)
            self.epoch ^= 1
            self.commit = 0
        if not i["aresetn"] and not presetn:
            self.banks = [default_config(), default_config()]
            self.epoch = 0

        # increments
        inc = [0] * STAT_N
        if i["ing_evt_valid"]:
            inc[0:4] = i["drop"]
        if i["out_stat_valid"]:
            inc[4] = i["out_stat_trunc"]
        inc[5] = int(i["vtx_frz_valid"] and i["vtx_frz_missing"])
        inc[6] = i["vtx_stat_late"]
        inc[7] = i["vtx_stat_unmatched"]
        inc[8] = i["vtx_stat_dup"]
        inc[9] = i["ing_stat_oos"]
        for p in range(NPORT):
            inc[10 + p] = (i["ing_stat_align_err"] >> p) & 1
            inc[10 + NPORT + p] = (i["ing_stat_proto_err"] >> p) & 1

        clear = [False] * STAT_N
        sticky_clear = 0
        self.resync = False
        if presetn and write is not None:
            addr, wdata, strb, merged = write
            kind, what = decode(addr)
            mask = sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)
            if kind == "COUNT":
                if strb & 1 and wdata & 1:
                    clear[what] = True
            elif kind in ("RES", "CDF") or (kind == "reg" and what in STAGING):
                self.staging = self.staged_after(addr, merged)
            elif what == "CTRL":
                if strb & 1:
                    self.commit = wdata & 1
                    self.resync = bool(wdata & 2)
                    if wdata & 4:
                        clear = [True] * STAT_N
                        sticky_clear = (1 << STAT_N) - 1
            elif what == "REF_PORT":
                self.ref_port = merged & 7
            elif what == "ERR":
                sticky_clear |= wdata & mask & ((1 << STAT_N) - 1)

        for k in range(STAT_N):
            base = 0 if clear[k] else self.counts[k]
            self.counts[k] = min(base + inc[k], MASK32)
            if inc[k]:
                self.sticky |= 1 << k
        self.sticky &= ~sticky_clear
        for k in range(STAT_N):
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
