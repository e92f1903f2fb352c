# =============================================================================
# config.py : configuration bank, registers and constant tables
# =============================================================================
import dataclasses
import math

# -----------------------------------------------------------------------------
# Frame and schedule
# -----------------------------------------------------------------------------
FRAME = 48
LATENCY = 150
NREG = 6
NSTREAM = 3
NRANK_FRAME = 18
NJET_FRAME = 12
NCAND_FRAME = NREG * NRANK_FRAME
BEAT_LAST = 46
OUT_BEATS = 15
BX_STEP = 6
BX_MOD = 4096

# cycles of the event on which a status increment reaches its counter
LAG_ALIGN = 2
LAG_PROTO = 2
T_STATUS = LATENCY

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
ID_VALUE = 0x54514A4D
VERSION_VALUE = 0x00000100
MASK32 = 0xFFFFFFFF
COUNT_MAX = MASK32

REG_ID = 0x000
REG_LATENCY = 0x004
REG_CTRL = 0x008
REG_STATE = 0x010
REG_EVENT = 0x014
REG_ORBIT = 0x018
REG_ERR = 0x01C
REG_VERSION = 0x020
REG_SEED_THR = 0x100
REG_CONE_R = 0x104
REG_JET_THR = 0x108
REG_ETA_MAX = 0x10C
REG_ORBIT_LEN = 0x110
REG_COUNT = 0x200

CTRL_COMMIT = 1 << 0
CTRL_RESYNC = 1 << 1
CTRL_CLEAR = 1 << 2

NCOUNT = 9
CNT_ALIGN = 0
CNT_PROTO = 3
CNT_JET_TRUNC = 6
CNT_JET_SAT = 7
CNT_MET_SAT = 8
COUNT_NAMES = ("ALIGN_PF0", "ALIGN_PF1", "ALIGN_PF2", "PROTO_PF0", "PROTO_PF1", "PROTO_PF2",
               "JET_TRUNC", "JET_SAT", "MET_SAT")

# staging registers: offset -> (Config field, field width)
STAGING = {
    REG_SEED_THR:  ("seed_thr",  14),
    REG_CONE_R:    ("cone_r",    8),
    REG_JET_THR:   ("jet_thr",   16),
    REG_ETA_MAX:   ("eta_max",   12),
    REG_ORBIT_LEN: ("orbit_len", 10),
}
CONE_R_MAX = 127
ORBIT_LEN_MIN = 4


@dataclasses.dataclass
class Config:
    seed_thr:  int = 20
    cone_r:    int = 92
    jet_thr:   int = 60
    eta_max:   int = 550
    orbit_len: int = 594

    def copy(self):
        return dataclasses.replace(self)

    def updated(self, **fields):
        new = self.copy()
        for name, value in fields.items():
            if not hasattr(new, name):
                raise KeyError(name)
            setattr(new, name, int(value))
        return new

    def to_dict(self):
        return dataclasses.asdict(self)


def as_config(cfg):
    """A Config from a Config, a dict of its fields or None."""
    if cfg is None:
        return Config()
    if isinstance(cfg, Config):
        return cfg
    return Config().updated(**dict(cfg))


# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------
TRIG_ONE = 32768
TRIG_SHIFT = 15
FINE_SHIFT = 11
PHI_PERIOD = 1440
PHI_HALF = 720
PHI_QUARTER = 360
CORDIC_N = 16
ANGLE_FRAC = 8
GAIN_SHIFT = 20

SIN_TABLE = [int(math.floor(TRIG_ONE * math.sin(j * math.pi / PHI_HALF) + 0.5))
             for j in range(PHI_QUARTER + 1)]
ATAN_TABLE = [int(math.floor((1 << ANGLE_FRAC) * PHI_HALF * math.atan(2.0 ** -i) / math.pi + 0.5))
              for i in range(CORDIC_N)]
CORDIC_K = math.prod(1.0 / math.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(CORDIC_N))
CORDIC_GAIN = int(math.floor(65536 * CORDIC_K + 0.5))
