.. ============================================================================
.. pvfind_spec.rst : tq_pvfind design specification
.. ============================================================================

=====================================
tq_pvfind design specification
=====================================

1 Design
========

tq_pvfind fills a pT-weighted histogram of track z0 over each event and
takes the window of W adjacent bins with the largest sum as the primary
vertex. The vertex z0 is the pT-weighted mean of the window's bin centres.
Every unit is a fixed-depth pipeline started by strobes from tq_pv_ctrl, so
the word of every event leaves exactly L_V cycles after the event's input
header, whatever the links carry. Ports, words and registers are in the
interface specification (tq_pvfind interface specification).

.. code-block:: text

   s_trk0..2 --> tq_pv_ingress --> tq_pv_hist --> tq_pv_peak --> m_vtx
                  frame, decode,    fill           window sums,
                  select, merge     histogram,     maximum tree,
                                    search copy    bins, quotient
                        ^               ^               ^
                        +----------- tq_pv_ctrl --------+
                      alignment, counters, schedule, banks, APB, status

The block reuses tq_pfc's control modules: the status counter
(tq_ctrl_count), the configuration banks (tq_ctrl_cfg) and the strobe
generator (tq_ctrl_strobe).

2 Arithmetic
============

2.1 Track selection
-------------------

An accepted track (interface specification, section "Framing checks") is
selected when PT >= PT_MIN and \|ETA\| <= ETA_MAX, with the items of the
event's epoch. \|ETA\| is taken at 13 bits, so ETA = -2048 gives 2048. The
track's weight is min(PT, PT_MAX) and its bin is

.. code-block:: text

   b = (Z0 + 512) >> s

with s = 2 at full size, so NBIN = 256 bins of 4 z0 LSB. The layout build
uses s = 5, 32 bins of 32 LSB. Up to three tracks arrive on one cycle. When
two or three selected tracks of one cycle share a bin, their weights are
added into the entry of the lowest-numbered link and the others are
cleared, so each bin receives at most one increment per cycle. The merge
changes no sum.

2.2 Histogram
-------------

H[b] of an event is the sum of the weights of the event's selected tracks
in bin b. A bin is 22 bits, enough for 141 tracks of weight 16383, so it
never saturates.

2.3 Peak search
---------------

The window sum of bin b is

.. code-block:: text

   S[b] = H[b] + H[b + 1] + ... + H[b + W - 1],   H[k] = 0 for k >= NBIN

for every b from 0 to NBIN - 1. The peak bin p is the bin with the largest
S[b], and the lowest such bin when several are equal. S = S[p]. When S is
zero or below PEAK_MIN the event has no vertex word. Otherwise

.. code-block:: text

   N  = sum over k = 0 .. W - 1 of k * H[p + k]
   q  = floor(2^s * N / S)
   Z0 = 2^s * p - 512 + 2^(s-1) + q
   SUM = min(S, 65535)

This is the pT-weighted mean of the window's bin centres,
2^s * p - 512 + (2^s - 1) / 2 + 2^s * N / S, rounded to the nearest z0 LSB
with halves rounded up. At full size Z0 = 4p - 510 + q. Because the mean
lies between the centres of the window's first and last filled bins, Z0 is
in [-510, 510] at full size and in [-496, 496] at the layout size, and
never needs a clamp. q is at most 2^s (W - 1), 12 at full size.

q is formed by s + 2 restoring compare-and-subtract steps, two a cycle,
from the top quotient bit down, on the numerator 2^s * N and the divisor S.
No divide operator is used, and the result is exact.

3 Schedule
==========

3.1 Offsets
-----------

Cycle 0 of an event is the cycle of its header beat on the links. The
steps of one event are listed in the table below for the full size. In the
layout build the maximum tree takes 3 cycles and the quotient 4, so L_V is
64 there.

===============================================  ===========
Step                                             Cycle
===============================================  ===========
Header beat on the links                         0
Header registered, alignment, counters, snapshot 1
Track of port cycle c decoded and selected       c + 2
Same-bin merge                                   c + 3
Added to the fill histogram, at the end of       c + 3
Last track beat on the links                     47
Search copy taken, fill histogram restarted      51
Pair sums                                        52
Window sums                                      53
Maximum tree, two levels a cycle                 54 to 57
Peak bins fetched                                58
N formed                                         59
Quotient, two steps a cycle                      60 to 61
Vertex word registered                           62
Vertex word on m_vtx (L_V)                       63
===============================================  ===========

3.2 Histogram copy
------------------

On cycle 51 of event N the merged lanes belong to the header beat of event
N + 1, and the fill histogram holds every track of N. On that cycle the
search copy takes the fill histogram, and the fill histogram takes that
cycle's increment instead of adding it, so the clear and the first track of
N + 1 never meet. The search copy holds N until cycle 51 of N + 1, after
the peak search of N has read its bins on cycle 58.

3.3 Configuration epoch
-----------------------

tq_pv_ctrl gives every event a tag with its event number, its epoch and
the BX of the counters on its cycle 1. The ingress stages read the cuts of
the frame's epoch, and tq_pv_peak takes the tag with its start strobe on
cycle 52 and reads W and PEAK_MIN of the tag's epoch. The word's BX is the
tag's BX, never the counters' value on the cycle the word leaves, because
the counters have moved to event N + 1 by then.

4 Units
=======

4.1 tq_pv_ingress
-----------------

tq_pv_ingress registers the three links, checks their framing against the
frame position from tq_pv_ctrl, decodes and selects each accepted track,
and merges tracks of one cycle that share a bin. It reports protocol and
alignment errors and the number of selected tracks per cycle to the status
counters.

4.2 tq_pv_hist
--------------

tq_pv_hist holds the fill histogram and the search copy as flip-flops with
explicit selects, so that no memory is inferred. Every bin compares its
index with the bins of the three merged lanes and adds the weight of the
one that matches.

4.3 tq_pv_peak
--------------

tq_pv_peak forms pair sums H[b] + H[b + 1], shared by every window of two
or more bins, then the window sums for the event's W. The maximum tree
compares neighbours at two levels a cycle, and the left (lower) input wins
a tie, which gives the lowest bin. The peak's W bins are fetched from the
search copy by the peak bin, N is formed with shifts and adds, and the
quotient is computed as in section 2.3. The word is registered in the unit
and drives m_vtx. No word is formed when S is zero or below PEAK_MIN.

4.4 tq_pv_ctrl
--------------

tq_pv_ctrl holds the alignment state, the frame position, the event, BX and
orbit counters, the tag history and the strobes, the APB register file, the
configuration banks and the status counters.

5 Resets
========

aresetn and a resync clear the ingress pipeline, both histograms, the peak
pipeline and its output register on the first reset cycle, and leave the
block unaligned. Nothing in the datapath holds a value across a reset.
