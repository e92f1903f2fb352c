# =============================================================================
# words.py : beats, frame slots and word packing
# =============================================================================
import collections

from .config import BEAT_LAST, FRAME, NRANK_FRAME, NREG, NSTREAM, OUT_BEATS

Beat = collections.namedtuple("Beat", ["tvalid", "tdata", "tlast", "tuser"])
IDLE = Beat(0, 0, 0, 0)

# tq_pfc candidate identifiers
ID_NULL = 0
ID_CH_HAD = 1
ID_ELECTRON = 2
ID_MUON = 3
ID_NE_HAD = 4
ID_PHOTON = 5

PT_MAX = (1 << 14) - 1

# input header bits
HDR_ORBIT = 1 << 12
HDR_VTX_MISS = 1 << 13
HDR_IN_TRUNC = 1 << 14
HDR_LINK_ERR = 1 << 15


def field(word, lsb, width):
    return (int(word) >> lsb) & ((1 << width) - 1)


def sfield(word, lsb, width):
    value = field(word, lsb, width)
    if value >> (width - 1):
        value -= 1 << width
    return value


def put(value, lsb, width):
    return (int(value) & ((1 << width) - 1)) << lsb


# -----------------------------------------------------------------------------
# Frame positions
# -----------------------------------------------------------------------------
def position(index):
    """(stream, beat) of the candidate with fixed index 18r + k."""
    region, rank = divmod(index, NRANK_FRAME)
    return rank % NSTREAM, 8 * region + 1 + rank // NSTREAM


def candidate_beats():
    return [8 * r + 1 + j for r in range(NREG) for j in range(NRANK_FRAME // NSTREAM)]


CANDIDATE_BEATS = frozenset(candidate_beats())
IDLE_BEATS = frozenset(b for b in range(1, FRAME) if b not in CANDIDATE_BEATS)


# -----------------------------------------------------------------------------
# Input words
# -----------------------------------------------------------------------------
def cand_word(pt, eta, phi, weight=255, cid=ID_CH_HAD, vtx=None, z0=0):
    """Candidate word in the tq_pfc output layout."""
    if vtx is None:
        vtx = 1 if cid in (ID_CH_HAD, ID_ELECTRON, ID_MUON) and weight else 0
    return (put(pt, 0, 14) | put(eta, 14, 12) | put(phi, 26, 11) | put(cid, 37, 3)
            | put(weight, 40, 8) | put(vtx, 48, 1) | put(z0, 49, 10))


def decode_cand(word):
    return {"pt": field(word, 0, 14), "eta": sfield(word, 14, 12), "phi": sfield(word, 26, 11),
            "weight": field(word, 40, 8)}


def header_word(bx, orbit, flags=0):
    if flags & ((1 << 13) - 1):
        raise ValueError("flags overlap BX or ORBIT")
    return put(bx, 0, 12) | put(1 if orbit else 0, 12, 1) | (int(flags) & ((1 << 64) - 1))


def decode_header(word):
    return {"bx": field(word, 0, 12), "orbit": field(word, 12, 1),
            "vtx_miss": field(word, 13, 1), "in_trunc": field(word, 14, 1),
            "link_err": field(word, 15, 1)}


# -----------------------------------------------------------------------------
# Output words
# -----------------------------------------------------------------------------
def out_header(bx, orbit, vtx_miss, in_trunc, link_err, epoch, proto_err, align_err,
               jet_trunc, jet_sat, met_sat, event):
    return (put(bx, 0, 12) | put(orbit, 12, 1) | put(vtx_miss, 13, 1) | put(in_trunc, 14, 1)
            | put(link_err, 15, 1) | put(epoch, 16, 1) | put(proto_err, 17, 1)
            | put(align_err, 18, 1) | put(jet_trunc, 19, 1) | put(jet_sat, 20, 1)
            | put(met_sat, 21, 1) | put(event, 32, 32))


def decode_out_header(word):
    names = ("orbit", "vtx_miss", "in_trunc", "link_err", "epoch", "proto_err", "align_err",
             "jet_trunc", "jet_sat", "met_sat")
    out = {"bx": field(word, 0, 12), "event": field(word, 32, 32), "spare": field(word, 22, 10)}
    for bit, name in enumerate(names):
        out[name] = field(word, 12 + bit, 1)
    return out


def jet_word(pt, eta, phi, nconst):
    return put(pt, 0, 16) | put(eta, 16, 12) | put(phi, 28, 11) | put(nconst, 39, 7)


def decode_jet(word):
    return {"pt": field(word, 0, 16), "eta": sfield(word, 16, 12), "phi": sfield(word, 28, 11),
            "nconst": field(word, 39, 7), "spare": field(word, 46, 18)}


def pxy_word(px, py):
    return put(px, 0, 16) | put(py, 16, 16)


def met_word(met, met_phi, sumet):
    return put(met, 0, 16) | put(met_phi, 16, 11) | put(sumet, 32, 16)


def decode_met(pxy, mag):
    return {"px": sfield(pxy, 0, 16), "py": sfield(pxy, 16, 16), "met": field(mag, 0, 16),
            "met_phi": sfield(mag, 16, 11), "sumet": field(mag, 32, 16),
            "spare": field(pxy, 32, 32) | field(mag, 27, 5) | field(mag, 48, 16)}


def output_beats(words):
    """The 48 beats of m_jet for the 15 output words of one event."""
    beats = [IDLE] * FRAME
    for b, word in enumerate(words):
        beats[b] = Beat(1, int(word), 1 if b == OUT_BEATS - 1 else 0, 1 if b == 0 else 0)
    return beats


# -----------------------------------------------------------------------------
# Frame slots
# -----------------------------------------------------------------------------
class Slot:
    """Input of one 48-cycle frame slot: streams[s][b] is the Beat of s_pf<s> on beat b."""

    def __init__(self, streams):
        if len(streams) != NSTREAM or any(len(beats) != FRAME for beats in streams):
            raise ValueError("a slot has 3 streams of 48 beats")
        self.streams = [[Beat(*(int(v) for v in beat)) for beat in beats] for beats in streams]

    @classmethod
    def idle(cls):
        return cls([[IDLE] * FRAME for _ in range(NSTREAM)])

    def copy(self):
        return Slot([list(beats) for beats in self.streams])

    def header(self, stream=0):
        beat = self.streams[stream][0]
        return beat.tdata if beat.tvalid and beat.tuser else None

    def candidates(self):
        """The 108 candidate words as sent, 0 where a beat is not a plain candidate beat."""
        out = []
        for index in range(NREG * NRANK_FRAME):
            stream, b = position(index)
            beat = self.streams[stream][b]
            out.append(beat.tdata if beat.tvalid else 0)
        return out

    def __eq__(self, other):
        return isinstance(other, Slot) and self.streams == other.streams

    def __repr__(self):
        return f"Slot(header={self.header(0)!r})"


def frame_from_candidates(bx, orbit, cands, flags=0, header=None):
    """A well-formed tq_pfc frame; cands holds up to 108 words by fixed index 18r + k."""
    cands = list(cands)
    if len(cands) > NREG * NRANK_FRAME:
        raise ValueError(f"{len(cands)} candidates, a frame holds {NREG * NRANK_FRAME}")
    cands += [0] * (NREG * NRANK_FRAME - len(cands))
    word = header_word(bx, orbit, flags) if header is None else int(header)
    streams = [[IDLE] * FRAME for _ in range(NSTREAM)]
    for s in range(NSTREAM):
        streams[s][0] = Beat(1, word, 0, 1)
    for index, cand in enumerate(cands):
        s, b = position(index)
        streams[s][b] = Beat(1, int(cand), 1 if b == BEAT_LAST else 0, 0)
    return Slot(streams)


# -----------------------------------------------------------------------------
# Faults
# -----------------------------------------------------------------------------
def set_beat(slot, s, b, beat):
    out = slot.copy()
    out.streams[s][b] = Beat(*beat)
    return out


def drop_header(slot, s):
    """Header beat of stream s replaced by an idle beat."""
    return set_beat(slot, s, 0, IDLE)


def set_header_word(slot, s, word):
    return set_beat(slot, s, 0, slot.streams[s][0]._replace(tdata=int(word)))


def corrupt_header(slot, s, field_name="bx", value=None, bit=None):
    """Header of stream s with one field changed.

    field_name "bx" adds 1 to BX (or sets it to value), "orbit" inverts ORBIT,
    "vtx_miss", "in_trunc" and "link_err" invert their bit, and "bit" inverts
    header bit number bit.
    """
    word = slot.streams[s][0].tdata
    if field_name == "bx":
        new_bx = (field(word, 0, 12) + 1) % 4096 if value is None else value
        word = (word & ~0xFFF) | put(new_bx, 0, 12)
    elif field_name == "orbit":
        word ^= HDR_ORBIT
    elif field_name in ("vtx_miss", "in_trunc", "link_err"):
        word ^= {"vtx_miss": HDR_VTX_MISS, "in_trunc": HDR_IN_TRUNC,
                 "link_err": HDR_LINK_ERR}[field_name]
    elif field_name == "bit":
        word ^= 1 << bit
    else:
        raise ValueError(field_name)
    return set_header_word(slot, s, word)


def clear_tvalid(slot, s, b):
    return set_beat(slot, s, b, slot.streams[s][b]._replace(tvalid=0))


def move_tlast(slot, s, b):
    """tlast of stream s taken off every beat and set on beat b (tvalid set there)."""
    out = slot.copy()
    for beat in range(FRAME):
        out.streams[s][beat] = out.streams[s][beat]._replace(tlast=0)
    out.streams[s][b] = out.streams[s][b]._replace(tvalid=1, tlast=1)
    return out


def set_tuser(slot, s, b):
    return set_beat(slot, s, b, slot.streams[s][b]._replace(tvalid=1, tuser=1))


def header_tlast(slot, s):
    return set_beat(slot, s, 0, slot.streams[s][0]._replace(tlast=1))


def valid_on_idle(slot, s, b, word=0):
    if b not in IDLE_BEATS:
        raise ValueError(f"beat {b} is not an idle beat")
    return set_beat(slot, s, b, Beat(1, int(word), 0, 0))


def silence(slot, s):
    """Stream s idle for the whole slot."""
    out = slot.copy()
    out.streams[s] = [IDLE] * FRAME
    return out
