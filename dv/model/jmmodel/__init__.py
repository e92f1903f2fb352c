# =============================================================================
# __init__.py : tq_jetmet reference model package
# =============================================================================
"""Transaction-level reference model of tq_jetmet, with its stimulus.

JetMetModel takes one 48-cycle frame slot per call and returns the 15
output words of the slot's event. algo holds the event arithmetic, gen the
candidate sets and frame sequences, cases the directed cases and metrics the
missing-energy accuracy figure.
"""

from . import algo, cases, config, gen, metrics, words
from .algo import met_double
from .config import Config
from .model import JetMetModel
from .words import (Beat, Slot, clear_tvalid, corrupt_header, drop_header, frame_from_candidates,
                    cand_word, header_tlast, move_tlast, set_beat, set_header_word, set_tuser,
                    silence, valid_on_idle)

__all__ = ["Beat", "Config", "JetMetModel", "Slot", "algo", "cand_word", "cases", "clear_tvalid",
           "config", "corrupt_header", "drop_header", "frame_from_candidates", "gen",
           "header_tlast", "met_double", "metrics", "move_tlast", "set_beat", "set_header_word",
           "set_tuser", "silence", "valid_on_idle", "words"]
