# =============================================================================
# geom.py : sector regions and coordinate conversion
# =============================================================================
NREG = 6
ETA_CTR = (-288, 288)
PHI_OFS = (-160, 0, 160)
CORE_ETA = 288
CORE_PHI = 80
EXT_ETA = 360
EXT_PHI = 152
PHI_PERIOD = 1440
DR_CLAMP = 127


def wrap(x):
    if x >= 720:
        return x - PHI_PERIOD
    if x < -720:
        return x + PHI_PERIOD
    return x


def region_rows(region):
    return region // 3, region % 3


def route(eta, phi, phi_ctr):
    """(region, leta, lphi, core) for every region of which the point is a member."""
    s = wrap(phi - phi_ctr)
    out = []
    for i in range(2):
        leta = eta - ETA_CTR[i]
        if not -EXT_ETA <= leta < EXT_ETA:
            continue
        for j in range(3):
            lphi = s - PHI_OFS[j]
            if not -EXT_PHI <= lphi < EXT_PHI:
                continue
            core = -CORE_ETA <= leta < CORE_ETA and -CORE_PHI <= lphi < CORE_PHI
            out.append((3 * i + j, leta, lphi, core))
    return out


def to_global(region, leta, lphi, phi_ctr):
    i, j = region_rows(region)
    return leta + ETA_CTR[i], wrap(lphi + PHI_OFS[j] + phi_ctr)


def dr2(eta_a, phi_a, eta_b, phi_b):
    de = min(abs(eta_a - eta_b), DR_CLAMP)
    dp = min(abs(phi_a - phi_b), DR_CLAMP)
    return de * de + dp * dp
