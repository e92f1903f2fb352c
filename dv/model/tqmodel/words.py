# =============================================================================
# words.py : link and output word packing
# =============================================================================

ID_NULL = 0
ID_CH_HAD = 1
ID_ELECTRON = 2
ID_MUON = 3
ID_NE_HAD = 4
ID_PHOTON = 5

PT_MAX = (1 << 14) - 1


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def sfield(word, lsb, width):
    value = field(word, lsb, width)
    if value >> (width - 1):
        value -= 1 << width
    return value


def put(value, lsb, width):
    return (int(value) & ((1 << width) - 1)) << lsb


# -----------------------------------------------------------------------------
# Input links
# -----------------------------------------------------------------------------
def encode_header(bx, orbit):
    return put(bx, 0, 12) | put(1 if orbit else 0, 12, 1)


def decode_header(word):
    return {"bx": field(word, 0, 12), "orbit": field(word, 12, 1)}


def encode_object(pt, eta, phi, z0=0):
    return put(pt, 0, 14) | put(eta, 14, 12) | put(phi, 26, 11) | put(z0, 37, 10)


def decode_object(word):
    return {"pt": field(word, 0, 14), "eta": sfield(word, 14, 12),
            "phi": sfield(word, 26, 11), "z0": sfield(word, 37, 10)}


def encode_vertex(bx, z0):
    return put(bx, 0, 12) | put(z0, 12, 10)


def decode_vertex(word):
    return {"bx": field(word, 0, 12), "z0": sfield(word, 12, 10)}


# -----------------------------------------------------------------------------
# Output streams
# -----------------------------------------------------------------------------
def encode_out_header(bx, orbit, vtx_miss, in_trunc, link_err, epoch, z0, event):
    return (put(bx, 0, 12) | put(orbit, 12, 1) | put(vtx_miss, 13, 1) | put(in_trunc, 14, 1)
            | put(link_err, 15, 1) | put(epoch, 16, 1) | put(z0, 17, 10) | put(event, 32, 32))


def decode_out_header(word):
    return {"bx": field(word, 0, 12), "orbit": field(word, 12, 1),
            "vtx_miss": field(word, 13, 1), "in_trunc": field(word, 14, 1),
            "link_err": field(word, 15, 1), "epoch": field(word, 16, 1),
            "z0": sfield(word, 17, 10), "event": field(word, 32, 32)}


def encode_candidate(pt, eta, phi, pid, weight=0, vtx=0, z0=0):
    return (put(pt, 0, 14) | put(eta, 14, 12) | put(phi, 26, 11) | put(pid, 37, 3)
            | put(weight, 40, 8) | put(vtx, 48, 1) | put(z0, 49, 10))


def decode_candidate(word):
    return {"pt": field(word, 0, 14), "eta": sfield(word, 14, 12), "phi": sfield(word, 26, 11),
            "id": field(word, 37, 3), "weight": field(word, 40, 8), "vtx": field(word, 48, 1),
            "z0": sfield(word, 49, 10)}
