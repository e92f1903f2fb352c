# =============================================================================
# met_ref.py : missing energy reference, bit-accurate and double precision
# =============================================================================
import math
import pathlib
import re

RTL = pathlib.Path(__file__).resolve().parents[3] / "rtl"


def read_defines():
    text = (RTL / "tq_jm_defs.vh").read_text()
    scalars = {name: int(value) for name, value in
               re.findall(r"^`define\s+(TQJ_\w+)\s+\(?(-?\d+)\)?\s*(?://.*)?$", text, re.M)}
    ranges = {name: (int(hi), int(lo)) for name, hi, lo in
              re.findall(r"^`define\s+(TQJ_\w+)\s+(\d+):(\d+)\s*(?://.*)?$", text, re.M)}
    return scalars, ranges


D, R = read_defines()

PT_MAX = (1 << D["TQJ_PT_W"]) - 1
PHI_MIN = -(1 << (D["TQJ_PHI_W"] - 1))
PHI_MAX = (1 << (D["TQJ_PHI_W"] - 1)) - 1
LIMIT16 = 65535

# round(256 x 720 atan(2^-i) / pi), as listed in the design specification
ATAN = [46080, 27203, 14373, 7296, 3662, 1833, 917, 458,
        229, 115, 57, 29, 14, 7, 4, 2]
GAIN = 39797


# =============================================================================
# Bit-accurate arithmetic
# =============================================================================
SINE = [int(math.floor(32768.0 * math.sin(j * math.pi / 720.0) + 0.5)) for j in range(361)]


def cos_sin(phi):
    """C(phi) and Sn(phi) from the quarter-wave table."""
    a = phi % 1440
    q, j = divmod(a, 360)
    if q == 0:
        return SINE[360 - j], SINE[j]
    if q == 1:
        return -SINE[j], SINE[360 - j]
    if q == 2:
        return -SINE[360 - j], -SINE[j]
    return SINE[j], -SINE[360 - j]


def clamp(value, low, high):
    return max(low, min(high, value))


def vector(fx, fy):
    """Magnitude, angle and magnitude limit flag of (fx, fy) by the CORDIC rule."""
    if fx == 0 and fy == 0:
        return 0, 0, False
    if fx < 0:
        x, y, z = -fx, -fy, (184320 if fy >= 0 else -184320)
    else:
        x, y, z = fx, fy, 0
    for i, step in enumerate(ATAN):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    raw = (x * GAIN + (1 << 19)) >> 20
    angle = (z + 128) >> 8
    if angle >= 720:
        angle -= 1440
    elif angle < -720:
        angle += 1440
    return min(raw, LIMIT16), angle, raw > LIMIT16


def sums(cands):
    """Exact AX, AY and ET over (pt, phi) pairs that contribute."""
    ax = ay = et = 0
    for pt, phi in cands:
        c, s = cos_sin(phi)
        ax += pt * c
        ay += pt * s
        et += pt
    return ax, ay, et


def reference(cands):
    """Expected fields of one event from its contributing (pt, phi) pairs."""
    ax, ay, et = sums(cands)
    rx = (ax + 16384) >> 15
    ry = (ay + 16384) >> 15
    px = clamp(rx, -32768, 32767)
    py = clamp(ry, -32768, 32767)
    sumet = min(et, LIMIT16)
    fx = (1024 - ax) >> 11
    fy = (1024 - ay) >> 11
    mag, angle, mag_over = vector(fx, fy)
    sat = px != rx or py != ry or sumet != et or mag_over
    return {"px": px, "py": py, "met": mag, "phi": angle, "sumet": sumet, "sat": int(sat),
            "ax": ax, "ay": ay, "fx": fx, "fy": fy}


def field(word, name):
    hi, lo = R[name]
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def pack(fields):
    word = 0
    for key, name, width in (("px", "TQJ_METR_PX", 16), ("py", "TQJ_METR_PY", 16),
                             ("met", "TQJ_METR_MAG", 16), ("phi", "TQJ_METR_PHI", 11),
                             ("sumet", "TQJ_METR_SUMET", 16)):
        word |= (fields[key] & ((1 << width) - 1)) << R[name][1]
    return word | (fields["sat"] << D["TQJ_METR_SAT"])


def unpack(word):
    return {"px": signed(field(word, "TQJ_METR_PX"), 16),
            "py": signed(field(word, "TQJ_METR_PY"), 16),
            "met": field(word, "TQJ_METR_MAG"),
            "phi": signed(field(word, "TQJ_METR_PHI"), 11),
            "sumet": field(word, "TQJ_METR_SUMET"),
            "sat": (word >> D["TQJ_METR_SAT"]) & 1}


# =============================================================================
# Double precision
# =============================================================================
def exact(cands):
    """Magnitude and angle (phi units) of the missing-energy vector in floating point."""
    fx = -sum(pt * math.cos(phi * math.pi / 720.0) for pt, phi in cands)
    fy = -sum(pt * math.sin(phi * math.pi / 720.0) for pt, phi in cands)
    return math.hypot(fx, fy), math.atan2(fy, fx) * 720.0 / math.pi


def angle_error(got, want):
    return abs((got - want + 720.0) % 1440.0 - 720.0)
