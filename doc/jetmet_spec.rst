.. ============================================================================
.. jetmet_spec.rst : tq_jetmet design specification
.. ============================================================================

=================================
tq_jetmet design specification
=================================

1 Design
========

tq_jetmet builds up to 12 seeded-cone jets and the missing transverse
energy of one sector from the 108 candidate slots of each event. It runs on
one clock (clk, 320 MHz) and takes a new event every 48 cycles. Every unit
is a fixed-depth pipeline started by strobes from tq_jm_ctrl, so the output
header of every event leaves exactly L_J = 150 cycles after its input
header, whatever the occupancy. This document states the arithmetic to the
bit. Ports, words and registers are in the interface specification
(tq_jetmet interface specification).

The units form the pipeline below.

.. code-block:: text

   s_pf0..2 -> tq_jm_ingress -+-> fill bank -> tq_jm_cone (engines 0, 1) -> tq_jm_outsort -> m_jet
                              +-> tq_jm_met ------------------------------------^
   APB <-> tq_jm_ctrl (alignment, counters, schedule, banks, registers, status)

tq_jm_ctrl is built on tq_pfc's control modules at the widths of tq_jetmet:
the saturating status counter (tq_ctrl_count), the configuration banks
(tq_ctrl_cfg) and the strobe generator (tq_ctrl_strobe, one region per
event).

Notation. Numbers are integers. ``a >> n`` is a floor shift, ``min`` and
``max`` are the usual ones, and ``mod`` returns a value in [0, m). Cycle c
of an event is c cycles after the cycle on which its header beats are
presented at the input ports.

2 Candidates
============

Each event has N = 6 x NRANK candidate slots, with NRANK = 18 in the
product. The slot of region r and rank k has index i = NRANK r + k, which
orders the slots as the fixed index 18r + k of the interface specification
does. A slot holds pT (14 bits), eta (12 bits signed), phi (11 bits signed)
and the contribution flag c, as the interface specification defines it.
A slot whose beat failed the frame checks holds a null word, so c is 0.
The layout build sets NRANK lower, and ranks k of NRANK and above are then
ignored as if they carried null words.

``wrap(x)`` is ((x + 720) mod 1440) - 720, which lies in [-720, 719].

3 Jets
======

3.1 Seeded cones
----------------

The jets of an event are found in NJET = 12 iterations (fewer in the layout
build). The iterations share one mask of claimed slots, clear at the start.
The configuration items are taken from the bank of the event's epoch.

.. code-block:: text

   claimed = none
   for t = 0 .. NJET - 1:
       open(i) = c(i) and not claimed(i)
       if no slot is open:               jet t does not exist
       s = open slot with the highest pT, the lowest index on a tie
       if pT(s) < SEED_THR:              jet t does not exist
       else:
           members = { i open : dr2(i, s) <= R * R }
           claimed = claimed + members
           jet t = ( sat16(sum of pT over members), eta(s), phi(s), |members| )

   deta(i, s) = min(|eta(i) - eta(s)|, 128)
   dphi(i, s) = min(|wrap(phi(i) - phi(s))|, 128)
   dr2(i, s)  = deta^2 + dphi^2
   sat16(x)   = min(x, 65535), and the jet's saturation flag is x > 65535

The seed is always a member of its own jet. The clamp at 128 is wider than
the largest radius of 127, so it never changes a decision. Once an
iteration finds no jet, no later iteration of the event finds one, because
the mask no longer changes.

The event's JET_TRUNC flag is set when, after the last iteration, an open
slot has pT of at least SEED_THR. JET_SAT is set when any jet has its
saturation flag.

3.2 Ranking
-----------

Jet a beats jet b when a exists and b does not, or both exist and pT(a) >
pT(b), or both exist with equal pT and a came from an earlier iteration.
Jets that do not exist are ranked among themselves by iteration. The rank
of a jet is the number of jets that beat it. The jet of rank q goes to
output beat q + 1 when it exists and its pT is at least JET_THR of the
event's epoch, and beat q + 1 carries a null word otherwise. Beats NJET + 1
to 12 carry null words.

4 Missing energy
================

4.1 cos and sin
---------------

The table S holds S(j) = round(32768 sin(j pi / 720)) for j = 0 to 360,
so S(0) = 0 and S(360) = 32768. It is generated with its generator and
committed. For a phi value, a = phi mod 1440, the quadrant q = a / 360
(integer division) and j = a mod 360 give C(phi) and Sn(phi) as in the
table below.

=====  ==============  ==============
q      C(phi)          Sn(phi)
=====  ==============  ==============
0      S(360 - j)      S(j)
1      -S(j)           S(360 - j)
2      -S(360 - j)     -S(j)
3      S(j)            -S(360 - j)
=====  ==============  ==============

4.2 Sums
--------

Over the contributing slots of the event, the exact sums below are formed.

.. code-block:: text

   AX = sum pT(i) C(phi(i))        AY = sum pT(i) Sn(phi(i))        ET = sum pT(i)

   px    = sats16((AX + 16384) >> 15)
   py    = sats16((AY + 16384) >> 15)
   sumET = min(ET, 65535)

   FX = (1024 - AX) >> 11           FY = (1024 - AY) >> 11

sats16 limits a value to [-32768, 32767]. FX and FY are the components of
the missing-energy vector (-px, -py) in units of 1/16 of an LSB, taken
from the exact sums so that the angle keeps its precision at small
magnitudes.

4.3 Magnitude and angle
-----------------------

A CORDIC in vectoring mode gives the magnitude and angle of (FX, FY). The
angle z carries 8 fraction bits below the phi LSB. The table T holds
T(i) = round(256 x 720 atan(2^-i) / pi) for i = 0 to 15, that is 46080,
27203, 14373, 7296, 3662, 1833, 917, 458, 229, 115, 57, 29, 14, 7, 4, 2.

.. code-block:: text

   if FX == 0 and FY == 0:   MET = 0, MET_PHI = 0
   else:
       if FX < 0:  x = -FX, y = -FY, z = (FY >= 0) ? 184320 : -184320
       else:       x = FX,  y = FY,  z = 0
       for i = 0 .. 15:
           if y >= 0:  x, y, z = x + (y >> i), y - (x >> i), z + T(i)
           else:       x, y, z = x - (y >> i), y + (x >> i), z - T(i)
       MET     = min((x * 39797 + 2^19) >> 20, 65535)
       MET_PHI = (z + 128) >> 8, then minus 1440 if at least 720,
                 plus 1440 if below -720

The three updates of an iteration use the values from before it. 39797 is
round(65536 K), with K the product of 1 / sqrt(1 + 2^-2i) over the 16
iterations. The registers of the CORDIC are wide enough that no value
overflows. MET_SAT is set when px, py, sumET or MET was limited.

5 Frame checks, alignment and header
====================================

tq_jm_ingress applies the frame checks of the interface specification to
the registered streams, and tq_jm_ctrl checks each header against its
counters, aligns, and keeps the header fields of the events in flight.
Those fields, and the flags of section 3 and 4, make the output header.

6 Schedule
==========

Every unit works at fixed cycles of the event, given in the table below.

===============================================  ==================
Step                                             Cycle
===============================================  ==================
Header beats at the input ports                  0
Header registered, checked, snapshot taken       1
Alignment and protocol errors to the counters    2, beat + 2
Candidates of beat b written to the fill bank    b + 2
and passed to tq_jm_met
Fill bank loaded into the engine of the event's  49
parity (even events engine 0, odd engine 1)
Iteration t of the engine                        50 + 7t to 56 + 7t
Missing-energy result registered, held to 167    119
Jets, truncation and missing energy taken by     144
tq_jm_outsort
Output header beat, event counters of the        150 (L_J)
output flags
===============================================  ==================

Each engine holds its copy of the bank from cycle 49 of its event to cycle
144, the last read of the copy, and is loaded again on cycle 49 + 96 = 145
for the event two later. The seed search, the cone test and the mask update
fit in the 7-cycle loop, and the pT sums of the jets are formed by a
pipelined adder tree outside the loop.

A strobe is registered from the event history on the cycle before it is
issued. A strobe that falls due on the first cycle of a datapath reset is
still issued, where tq_pfc holds it low (RESET_MASK of tq_ctrl_strobe
cleared). The header fields of an event are fetched for tq_jm_outsort by a
strobe on cycle 143, one cycle before its rank strobe.

7 Invariants
============

The following hold for every event and are checked by the testbench.

* The output header leaves exactly L_J = 150 cycles after the input header.
* Every aligned event gives exactly one output frame, one every 48 cycles.
* No slot is a member of two jets, and every member contributes.
* Output jets are in pT non-increasing order.
