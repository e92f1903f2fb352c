# =============================================================================
# __init__.py : tarqeq-pfc reference model package
# =============================================================================
"""Transaction-level reference model of tarqeq-pfc, with its event generator.

The model reads a port-level trace (build_trace) the way the block sees its
links and predicts every output beat and status counter. Trace cycle t is
the value on the ports at clock edge t, for inputs and outputs alike.

Event generator physics (tqmodel.gen)

Units follow the link words: pT in 0.25 GeV, eta and phi in pi/720 and z0
in the track z0 unit. Positions are drawn in sector coordinates (eta, and
phi relative to the sector phi centre) and converted to global phi with
the wrap, so the same event can be placed on any sector.

Pile-up. The number of pile-up vertices is Poisson with mean n_pu, and each
vertex has its z0 drawn from a normal of width 100 around zero. A vertex
puts a Poisson number of soft particles into the sector: charged pions
(mean 1.2, pT 2 GeV plus an exponential of mean 1.5 GeV), neutral hadrons
(mean 0.4, pT 1 GeV plus an exponential of mean 1.5 GeV) and photons (mean
0.8, pT 0.5 GeV plus an exponential of mean 1 GeV). They are spread evenly
over an area a little larger than the sector with its margins, so a few
fall outside it.

Jets. Every hard jet comes from the primary vertex, whose z0 is normal
with width 60. Its pT is 30 GeV plus an exponential of mean 40 GeV, shared
among 2 plus a Poisson(8) number of particles by a Dirichlet split. Each
particle lies within a normal spread of 15 LSB around the axis and is a
charged pion (60 %), a pi0 giving two photons (25 %) or a neutral hadron
(15 %). An event gets an isolated electron (track and matching EM cluster)
and a muon (track and muon object) with probability 0.3 each.

Detector response. A charged pion leaves a track (z0 resolution 3) and
deposits, half of the time, a fraction up to 0.4 of its pT in the EM
calorimeter and the rest, smeared by 20 %, in the hadronic one. Deposits of
one calorimeter within 6 LSB of each other are merged into one cluster at
their pT-weighted centre. Tracks and hadronic clusters below 2 GeV and EM
clusters below 1 GeV are not sent. Objects are spread over the links of
their type at random, at most 47 per link, the softest ones being left out.

Every object dict carries its truth in "pv", the fraction of its pT that
comes from the primary vertex.
"""

from .config import FULL, Config, Sizes
from .model import Frame, Model, Result
from .trace import EventSpec, Trace, build_trace, obj

__all__ = ["FULL", "Config", "EventSpec", "Frame", "Model", "Result", "Sizes", "Trace",
           "build_trace", "obj"]
