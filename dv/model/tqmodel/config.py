# =============================================================================
# config.py : configuration bank and constant tables
# =============================================================================
import dataclasses
import math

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
