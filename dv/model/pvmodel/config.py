# =============================================================================
# config.py : tq_pvfind configuration, registers and schedule
# =============================================================================
import dataclasses

# -----------------------------------------------------------------------------
# Frame and schedule
# -----------------------------------------------------------------------------
FRAME = 48
NLINK = 3
MAX_BEATS = 47
BX_STEP = 6
BX_MOD = 4096
Z0_RANGE = 1024
Z0_OFFSET = 512

T_COPY = FRAME + 3
T_PEAK = T_COPY + 1

# cycles from the cause to the counter increment
LAG_ALIGN = 2
LAG_PROTO = 2
LAG_SEL = 3
LAG_WORD = 1

# -----------------------------------------------------------------------------
# Widths and limits
# -----------------------------------------------------------------------------
PT_W = 14
ETA_W = 12
Z0_W = 10
SUM_MAX = 65535
WIN_MIN = 1
WIN_MAX = 4
ORBIT_LEN_MIN = 4
REF_PORT_MAX = 2
COUNT_MAX = (1 << 32) - 1
MASK32 = (1 << 32) - 1

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
ID_VALUE = 0x54515056
VERSION_VALUE = 0x00000100

REG_ID = 0x000
REG_LATENCY = 0x004
REG_CTRL = 0x008
REG_REF_PORT = 0x00C
REG_STATE = 0x010
REG_EVENT = 0x014
REG_ORBIT = 0x018
REG_ERR = 0x01C
REG_VERSION = 0x020
REG_PT_MIN = 0x100
REG_PT_MAX = 0x104
REG_ETA_MAX = 0x108
REG_WINDOW = 0x10C
REG_PEAK_MIN = 0x110
REG_ORBIT_LEN = 0x114
REG_COUNT = 0x200

CTRL_COMMIT = 1 << 0
CTRL_RESYNC = 1 << 1
CTRL_CLEAR = 1 << 2

NCOUNT = 9
CNT_ALIGN = 0
CNT_PROTO = 3
CNT_NO_VTX = 6
CNT_VTX_SENT = 7
CNT_TRK_SEL = 8
COUNT_NAMES = ("ALIGN_TRK0", "ALIGN_TRK1", "ALIGN_TRK2", "PROTO_TRK0", "PROTO_TRK1",
               "PROTO_TRK2", "NO_VTX", "VTX_SENT", "TRK_SEL")

# staging registers: offset, configuration field and field width
STAGING = {
    REG_PT_MIN:    ("pt_min",    14),
    REG_PT_MAX:    ("pt_max",    14),
    REG_ETA_MAX:   ("eta_max",   12),
    REG_WINDOW:    ("window",    3),
    REG_PEAK_MIN:  ("peak_min",  16),
    REG_ORBIT_LEN: ("orbit_len", 10),
}

REGISTERS = {
    "ID": REG_ID, "LATENCY": REG_LATENCY, "CTRL": REG_CTRL, "REF_PORT": REG_REF_PORT,
    "STATE": REG_STATE, "EVENT": REG_EVENT, "ORBIT": REG_ORBIT, "ERR": REG_ERR,
    "VERSION": REG_VERSION, "PT_MIN": REG_PT_MIN, "PT_MAX": REG_PT_MAX,
    "ETA_MAX": REG_ETA_MAX, "WINDOW": REG_WINDOW, "PEAK_MIN": REG_PEAK_MIN,
    "ORBIT_LEN": REG_ORBIT_LEN,
}
for _index, _name in enumerate(COUNT_NAMES):
    REGISTERS[_name] = REG_COUNT + 4 * _index
RO_REGS = (REG_ID, REG_LATENCY, REG_STATE, REG_EVENT, REG_ORBIT, REG_VERSION)


def latency(bin_shift):
    """L_V of a build: header to vertex word, in cycles."""
    bin_w = 10 - bin_shift
    tree = (bin_w + 1) // 2
    quotient = (bin_shift + 2 + 1) // 2
    return T_PEAK + 2 + tree + 2 + quotient + 1


# -----------------------------------------------------------------------------
# Configuration bank
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class PvConfig:
    """One configuration bank, with the bin shift of the build it runs on."""

    pt_min:    int = 8
    pt_max:    int = 512
    eta_max:   int = 550
    window:    int = 3
    peak_min:  int = 1
    orbit_len: int = 594
    bin_shift: int = 2

    @property
    def nbin(self):
        return Z0_RANGE >> self.bin_shift

    @property
    def latency(self):
        return latency(self.bin_shift)

    def copy(self):
        return dataclasses.replace(self)

    def updated(self, **fields):
        for name in fields:
            if not hasattr(self, name):
                raise KeyError(name)
        return dataclasses.replace(self, **fields)

    def defaults(self):
        """A bank of reset values for the same build."""
        return PvConfig(bin_shift=self.bin_shift)
