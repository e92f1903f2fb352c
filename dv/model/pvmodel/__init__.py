# =============================================================================
# __init__.py : tq_pvfind reference model package
# =============================================================================
"""Reference model of tq_pvfind, with its event generator.

find_vertex is the bit-accurate peak search of one event and z0_double the
same window's vertex in double precision. PvModel runs the three track
links, resets and APB writes of a whole test cycle by cycle and predicts
every m_vtx word, every register read and the status counters. The link
framing decisions are tq_pfc's model's own.
"""

from . import config, gen, words
from .config import PvConfig
from .model import PvModel, Vertex, find_vertex, round_half_up, z0_double
from .words import decode_vertex, header_word, track_word, vertex_word

__all__ = ["PvConfig", "PvModel", "Vertex", "config", "decode_vertex", "find_vertex", "gen",
           "header_word", "round_half_up", "track_word", "vertex_word", "words", "z0_double"]
