# =============================================================================
# words.py : tq_pvfind link and vertex words
# =============================================================================
from tqmodel import words as pfc_words

field = pfc_words.field
sfield = pfc_words.sfield
put = pfc_words.put


# -----------------------------------------------------------------------------
# Track links
# -----------------------------------------------------------------------------
def header_word(bx, orbit):
    return pfc_words.encode_header(bx, orbit)


def decode_header(word):
    return pfc_words.decode_header(word)


def track_word(pt, eta, z0, phi=0):
    return pfc_words.encode_object(pt, eta, phi, z0)


def decode_track(word):
    item = pfc_words.decode_object(word)
    return {"pt": item["pt"], "eta": item["eta"], "z0": item["z0"]}


# -----------------------------------------------------------------------------
# Vertex word
# -----------------------------------------------------------------------------
def vertex_word(bx, z0, total):
    """m_vtx word: BX, vertex z0 and peak window sum (saturated by the caller)."""
    return put(bx, 0, 12) | put(z0, 12, 10) | put(total, 22, 16)


def decode_vertex(word):
    return {"bx": field(word, 0, 12), "z0": sfield(word, 12, 10), "sum": field(word, 22, 16),
            "spare": word >> 38}
