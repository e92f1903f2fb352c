# =============================================================================
# config.py : configuration bank and constant tables
# =============================================================================
import dataclasses
import math
import re

# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------
RECIP = [int(math.floor(32768.0 / (129 + 2 * f) + 0.5)) for f in range(64)]
LOG2 = [int(math.floor(64.0 * math.log2(1.0 + (j + 0.5) / 64.0) + 0.5)) for j in range(64)]
CDF_DEFAULT = [min(255, int(math.floor(256.0 * math.erf(i / (4.0 * math.sqrt(2.0))) + 0.5)))
               for i in range(17)]
RES_DEFAULT = [8 + 10 * i for i in range(16)]

MARGIN = 72
ORBIT_LEN_MIN = 4
NOUT = 18


def _res_default():
    return list(RES_DEFAULT)


def _cdf_default():
    return list(CDF_DEFAULT)


@dataclasses.dataclass
class Config:
    phi_ctr:   int = 0
    r_had:     int = 24
    r_em:      int = 12
    r_mu:      int = 8
    r_pmin:    int = 2
    r_pmax:    int = 64
    em_thr:    int = 8
    z0_win:    int = 20
    z0_def:    int = 0
    eta_fwd:   int = 500
    c_med:     int = 64
    c_irms:    int = 32
    c_ptcut:   int = 4
    f_med:     int = 64
    f_irms:    int = 32
    f_ptcut:   int = 8
    orbit_len: int = 594
    ref_port:  int = 0
    res:       list = dataclasses.field(default_factory=_res_default)
    cdf:       list = dataclasses.field(default_factory=_cdf_default)

    def copy(self):
        return dataclasses.replace(self, res=list(self.res), cdf=list(self.cdf))

    def updated(self, **fields):
        new = self.copy()
        for name, value in fields.items():
            if not hasattr(new, name):
                raise KeyError(name)
            setattr(new, name, list(value) if isinstance(value, (list, tuple)) else value)
        return new

    def to_dict(self):
        return dataclasses.asdict(self)

    @classmethod
    def from_dict(cls, fields):
        return cls().updated(**fields)

    def cone_violations(self):
        """Names of the cone limits of the design specification that this bank breaks."""
        bad = []
        checks = [
            ("2 R_had", 2 * self.r_had, MARGIN),
            ("R_had + 2 R_mu", self.r_had + 2 * self.r_mu, MARGIN),
            ("R_had + 3 R_em", self.r_had + 3 * self.r_em, MARGIN),
            ("R_had + 2 R_em + 2 R_mu", self.r_had + 2 * self.r_em + 2 * self.r_mu, MARGIN),
            ("R_pmax", self.r_pmax, MARGIN),
            ("R_pmin", self.r_pmin, self.r_pmax),
        ]
        for name, value, limit in checks:
            if value > limit:
                bad.append(name)
        if self.r_pmin < 1:
            bad.append("R_pmin minimum")
        if self.orbit_len < ORBIT_LEN_MIN:
            bad.append("ORBIT_LEN minimum")
        return bad


# -----------------------------------------------------------------------------
# Region capacities
# -----------------------------------------------------------------------------
DEFINES = {"ntrk": "TQ_NTRK", "nhad": "TQ_NHAD", "nem": "TQ_NEM", "nmu": "TQ_NMU",
           "nch": "TQ_NCH", "nne": "TQ_NNE"}


@dataclasses.dataclass(frozen=True)
class Sizes:
    """Region list capacities and slot counts of one build of the RTL."""

    ntrk: int = 22
    nhad: int = 15
    nem:  int = 12
    nmu:  int = 2
    nch:  int = 22
    nne:  int = 27

    def __post_init__(self):
        for name in DEFINES:
            if getattr(self, name) < 1:
                raise ValueError(f"{name} {getattr(self, name)} below 1")
        if self.nch != self.ntrk:
            raise ValueError(f"{self.nch} charged slots for {self.ntrk} tracks")
        if self.nne != self.nhad + self.nem:
            raise ValueError(f"{self.nne} neutral slots for {self.nhad} hadronic and "
                             f"{self.nem} EM clusters")

    @property
    def capacity(self):
        return {"trk": self.ntrk, "had": self.nhad, "em": self.nem, "mu": self.nmu}

    @property
    def max_candidates(self):
        return self.nch + self.nne

    def defines(self):
        """Verilog defines of this build, as -D options."""
        return [f"-D{macro}={getattr(self, name)}" for name, macro in DEFINES.items()]

    @classmethod
    def from_defines(cls, text):
        """Sizes from -DTQ_NAME=value options. A name not given keeps its full-size value."""
        found = dict(re.findall(r"-D(TQ_N[A-Z]+)=(\d+)", text))
        unknown = set(found) - set(DEFINES.values())
        if unknown:
            raise ValueError(f"unknown capacity defines {sorted(unknown)}")
        fields = {name: int(found[macro]) for name, macro in DEFINES.items() if macro in found}
        return cls(**fields)


FULL = Sizes()
