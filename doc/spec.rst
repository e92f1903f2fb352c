.. ============================================================================
.. spec.rst : tarqeq-pfc design specification
.. ============================================================================

==================================
tarqeq-pfc design specification
==================================

1 Design
========

tarqeq-pfc correlates the tracks, calorimeter clusters and muons of one
detector sector into particle-flow candidates and weights the neutral ones
with PUPPI. It runs on one clock (clk, 320 MHz). One event arrives every 48
cycles and is processed as six regions of 8 cycles each. Every unit is a
fixed-depth pipeline started by strobes from tq_ctrl, so the first output
word of every event leaves exactly L = 133 cycles after its input header,
whatever the occupancy. This document states every unit's arithmetic to the
bit. The ports, words and registers seen from outside are in the interface
specification (tarqeq-pfc interface specification).

The units form one pipeline.

.. code-block:: text

   s_trk0..2 s_had0..1 s_em0..1 s_mu                      s_vtx
        |                                                   |
   tq_ingress -> tq_regbuf -> tq_link -> tq_vtxassoc -> tq_puppi -> tq_outsort -> m_pf0..2
        ^            ^           ^            ^             ^            ^
        +------------+-----------+---- tq_ctrl (frame, schedule, configuration, APB)

Notation. Numbers are integers. ``a >> n`` is a floor shift, ``clamp(x,
lo, hi)`` limits x to the range, and ``msb(x)`` is the index of the highest
set bit of a positive x. Cycle c of event N is c cycles after the cycle on
which N's header beats are presented at the object ports.

2 Coordinates and regions
=========================

2.1 Global and local coordinates
--------------------------------

pT is 14 bits unsigned with an LSB of 0.25 GeV. Global eta is 12 bits
signed and global phi is 11 bits signed in [-720, 719], both with an LSB of
pi/720. Track z0 is 10 bits signed. Inside the datapath, eta and phi are
10-bit signed offsets from the region centre.

``wrap(x)`` maps an integer to [-720, 719] by adding or subtracting 1440.
Every use below needs at most one correction.

2.2 Regions
-----------

The sector has two eta rows (i = 0, 1) and three phi columns (j = 0, 1, 2).
Region r = 3i + j. The region centres and extents are given in the table
below, in LSB. The sector phi centre P is a configuration item.

==================  ==========================  ===========================
Quantity            eta                         phi
==================  ==========================  ===========================
Centre              C_eta(i) = -288, +288       C_phi(j) = -160, 0, +160
Core half-width     288                         80
Margin              72                          72
Extended half-width 360                         152
==================  ==========================  ===========================

For an object at global (eta, phi) and region r = 3i + j:

.. code-block:: text

   s        = wrap(phi - P)
   leta(i)  = eta - C_eta(i)
   lphi(j)  = s - C_phi(j)
   member   = -360 <= leta(i) < 360  and  -152 <= lphi(j) < 152
   core     = -288 <= leta(i) < 288  and   -80 <= lphi(j) <  80

An object is routed to every region of which it is a member (at most four)
with local coordinates (leta(i), lphi(j)) and that region's core flag. Core
areas are half-open, so a point is in exactly one core when it is in the
sector core. An object that is a member of no region is out of sector: it
is dropped and counted.

The inverse, for a candidate of region r, is:

.. code-block:: text

   eta = leta + C_eta(i)            (12 bits signed)
   phi = wrap(lphi + C_phi(j) + P)  (11 bits signed)

2.3 Distance
------------

For two objects of the same region:

.. code-block:: text

   dR2 = min(|leta_a - leta_b|, 127)^2 + min(|lphi_a - lphi_b|, 127)^2

A pair is in a cone of radius R (a configuration item in LSB) when
``dR2 <= R * R``. A PUPPI pair also needs ``dR2 >= Rmin * Rmin``.

2.4 Cone limits
---------------

A core candidate must come out the same in every region that sees it, so
every chain of links that decides it must lie inside the 72 LSB margin.
Working the link rules of section 4.3 through, the longest chains are a
hadronic cluster to its tracks, their EM clusters, those clusters' other
tracks and their EM clusters or muons. The cone radii must therefore meet
every limit in the table below. The defaults meet them, and tq_ctrl refuses
a configuration write that breaks one.

=======================================  =========  ==================
Limit                                    Maximum    Default value
=======================================  =========  ==================
2 R_had                                  72         48
R_had + 2 R_mu                           72         40
R_had + 3 R_em                           72         60
R_had + 2 R_em + 2 R_mu                  72         64
R_pmax                                   72         64
R_pmin                                   R_pmax     2 (minimum 1)
=======================================  =========  ==================

2.5 Region capacities
---------------------

The region lists and candidate slots have fixed capacities, set when the
RTL is built by the Verilog defines in the table below. The full size is
the default. The layout of the ASAP7 flow builds the same RTL at smaller
values, given in its configuration, and every set of capacities that is
laid out is also simulated.

===================================  =========  =========
Capacity                             Define     Full size
===================================  =========  =========
Tracks per region, N_trk             TQ_NTRK    22
Hadronic clusters per region, N_had  TQ_NHAD    15
EM clusters per region, N_em         TQ_NEM     12
Muons per region, N_mu               TQ_NMU     2
Charged slots                        TQ_NCH     22
Neutral slots                        TQ_NNE     27
===================================  =========  =========

Every kept track has its own charged slot and every kept cluster its own
neutral slot, so TQ_NCH must equal N_trk and TQ_NNE must equal N_had +
N_em. Everything else, the schedule and the 18 output slots per region
included, is the same at every size. When N_trk + N_had + N_em is 18 or
less, no candidate is ever truncated at the output.

3 Schedule
==========

The schedule is given below in cycles of event N. Region r adds 8r to every
row from the read-bank read onwards. L is the header cycle of the output
frame.

=========================================================  =======
Step                                                       Cycle
=========================================================  =======
Input header beats at the ports                            0
Header registered, ``ing_hdr`` from tq_ctrl                1
Last object beat at the ports                              47
Event status from tq_ingress (``ing_evt_valid``)           51
Read bank holds event N (until cycle 99)                   52
Region read strobe ``rb_rd``                               52
Region into tq_link (``link_start``)                       53
Last port cycle on which a vertex word is accepted         72
Vertex freeze strobe (F, ``vtx_freeze``)                   74
Frozen vertex out (``vtx_frz_valid``)                      75
Region into tq_vtxassoc (``vtx_start``)                    79
Region released (V, ``vtx_rel``)                           80
Region into tq_puppi (``puppi_start``)                     81
Region into tq_outsort (``out_start``)                     117
Output header request (``out_hdr_valid``)                  132
Output header beat (L)                                     133
Region r candidate beats                                   134 + 8r to 139 + 8r
=========================================================  =======

Each strobe is issued by tq_ctrl with the region index and the event tag,
on the cycle when the unit's input bundle must be valid. The upstream unit
raises its own valid on the same cycle, and a bound checker asserts that the
two agree in cycle, region and tag. Unit budgets are 26 cycles for tq_link,
36 for tq_puppi and 16 for tq_outsort. Every unit accepts a new region
every 8 cycles and may hold several regions in flight.

The event tag is 9 bits: the event number modulo 256 and the configuration
epoch (bit 8). Event numbers count from 0 at the aligning event.

4 Units
=======

4.1 tq_ingress
--------------

tq_ingress registers the eight object links and checks their framing
against the frame position from tq_ctrl (interface specification, section
"Link framing"). Accepted object beats are decoded and routed with section
2.2, using P of the event's epoch.

Each cycle, for each region and object type, the objects routed to that
region in that cycle (at most one per link) are sorted into lanes by pT,
highest first, ties kept in link order (s_trk0 before s_trk1 before
s_trk2). Valid lanes are packed from lane 0. Lane bus slot (r, k) holds
lane k of region r. ``lane_sof`` marks the lanes that carry port cycle 0
of an event, with its tag, and travels with the data.

The unit counts, per event, region and type, the objects routed. The drops
of a type are ``sum over r of max(0, routed(r) - capacity)``. The drop
counts and the event's link-error flag are reported on cycle 51.

Port cycle c reaches the lanes on cycle c + 3.

4.2 tq_regbuf
-------------

Each region and type has a fill list: a register list kept sorted by pT,
highest first, ties in arrival order (earlier cycle first, then lower
lane). Each cycle the list merges its type's lanes. An entry keeps its
place against a lane of equal pT. Entries pushed past the capacity are
lost, which keeps the highest pT. The capacities are N_trk, N_had, N_em
and N_mu of section 2.5.

On the cycle that ``lane_sof`` arrives, the merged lists of the finished
event are written into the read bank and the fill lists restart empty with
that cycle's lanes. The read bank of event N is valid on cycles 52 to 99.
On ``rb_rd`` the selected region's lists are registered and presented on
the next cycle with ``rb_valid``. Entry k of a list is object k; valid
entries are packed from entry 0.

The resulting list of a region and type is exactly the objects routed to
it, stably sorted by (pT descending, port cycle ascending, link ascending),
truncated to the capacity.

4.3 tq_link
-----------

tq_link takes a region's tracks t, hadronic clusters h, EM clusters e and
muons m, with indices as in the lists. Tracks are held in parallel while
the clusters stream past them, two hadronic and two EM clusters a cycle
over 8 cycles, muons on the first. The result is fully defined by the
rules below, whatever the internal order. "Closest" means least dR2 within
the cone, ties to the lowest index.

Step 1, muons. Each valid muon m takes its closest valid track within
R_mu. A track taken by a muon is a muon track. When both muons take the
same track, muon 0 keeps it and muon 1 is unlinked. Unlinked muons produce
nothing.

Step 2, links. Every other valid track t takes e(t), its closest valid EM
cluster within R_em, and h(t), its closest valid hadronic cluster within
R_had. Either may be absent.

Step 3, electrons. For each EM cluster e, S(e) is the set of non-muon
tracks with e(t) = e, and t_e is the lowest-index track in S(e). The
resolution LUT gives ``res(p) = RES[min(p >> 6, 15)]`` for a pT or pT sum
p. t_e is an electron when ``|pT(e) - pT(t_e)| <= res(pT(t_e))``. Its EM
cluster is then consumed. No other track of S(e) is an electron.

Step 4, EM energy. An EM cluster e that no electron consumed is:

* merged into h(t_e) when S(e) is not empty and h(t_e) exists;
* otherwise a photon source. U(e) is the set of tracks of S(e) with no
  hadronic link, ``rem = pT(e) - sum of pT(t) over U(e)``, and a photon
  with pT = rem is emitted when ``rem > EM_THR``. When S(e) is empty the
  photon's pT is pT(e), still subject to EM_THR.

Step 5, hadronic clusters. For each valid cluster h, T(h) is the set of
non-muon, non-electron tracks with h(t) = h,

.. code-block:: text

   E(h)   = pT(h) + sum of pT(e) over EM clusters merged into h
   sum(h) = sum of pT(t) over T(h)
   rem    = E(h) - sum(h)

and a neutral hadron with pT = min(rem, 16383) is emitted when
``rem > res(sum(h))``. Sums are exact (20 bits).

Step 6, output. Every valid track gives one charged candidate at index
t, with the track's pT, eta, phi, z0 and core flag and the ID muon,
electron or charged hadron. Neutral slot h (0 to N_had - 1) holds the
neutral hadron of cluster h, and slot N_had + e holds the photon of EM
cluster e, each with its cluster's eta, phi and core flag. Slots without a
candidate have valid clear and all fields zero. Weights and vertex flags
are zero.

The region leaves with ``lk_valid`` on cycle 79 + 8r, and the output
register holds it from cycle 78 + 8r to 85 + 8r. The resolution LUT and
EM_THR are read from the bank of the region's epoch when they are used and
are not copied with the region.

tq_link copies the region from tq_regbuf on ``link_start`` and streams the
clusters from that copy on the 8 cycles after the strobe. tq_regbuf shows
the region only on the strobe cycle and the 7 cycles after it, because its
next read follows 8 cycles later. Streaming from tq_regbuf directly would
start the stream on the strobe cycle, with the first pair select and the
cone squares decoded in the same cycle as the first dR2 subtraction, and
every later stage of tq_link would move by one cycle. The copy (2,056
flip-flops at full size) is kept to avoid that retiming of the whole unit.

The muon pair engines (44 at full size) are not shared with the EM
engines. With 12 EM clusters the EM engines are idle only on stream cycles
7 and 8 after ``link_start``, behind the last EM cluster pair, and a muon
result from those cycles would be ready on cycle 13. The electron selection needs the muon tracks on
cycle 9, and the separate engines have them on cycle 7. Sharing would
therefore lengthen tq_link by four cycles and put a cone and position
select in front of every EM pair engine.

4.4 tq_vtxassoc
---------------

Two pending slots hold the vertex words of the two newest events. A slot
opens with its event's BX on ``vtx_open`` (cycle 1, covering port cycle 0)
and accepts words presented on port cycles 0 to 72 of its event. A vertex
word is matched by BX ID.

==========================================================  ==================
Vertex word                                                 Action
==========================================================  ==================
BX of an open slot that has no word                         Stored
BX of an open slot that already has a word                  Dropped, duplicate
BX of a slot whose window has closed                        Dropped, late
Any other BX                                                Dropped, unmatched
==========================================================  ==================

While the block is unaligned, and until the first ``vtx_open`` after a
reset or resync, the vertex link is ignored and nothing is counted.

On ``vtx_freeze`` (cycle 74) the slot of the event is frozen into a
two-entry table indexed by tag bit 0. The entry holds the stored z0, or
Z0_DEF of the event's epoch with the missing flag set when no word was
stored. The frozen values are reported on cycle 75.

A region from tq_link is announced on ``vtx_start`` (cycle 79 + 8r) and
read from the output register of tq_link on ``vtx_rel`` (cycle 80 + 8r),
when it takes its event's frozen z0 and missing flag. No copy of the
records is kept, and the bound checker asserts that they are unchanged
between the two strobes. Each charged candidate
gets ``vtx = valid and |z0(t) - z0| <= Z0_WIN``. Charged pT is unchanged.
The region is presented to tq_puppi on cycle 81 + 8r with the z0, the
missing flag and the vertex tag (the tag of the frozen entry used).

4.5 tq_puppi
------------

For every valid neutral n the unit sums, over every valid charged
candidate c with the vertex flag set and
``R_pmin^2 <= dR2(n, c) <= R_pmax^2``, an approximation of pT(c)^2 / dR2
in a 36-bit accumulator with 12 fractional bits. The arithmetic is below.

Per charged candidate (once per region):

.. code-block:: text

   q   = pT(c)^2                           (28 bits; q = 0 gives no term)
   e_q = msb(q)
   m_q = (q << (27 - e_q)) >> 20           (8 bits, 128..255)

Per pair, with d = dR2:

.. code-block:: text

   e_d  = msb(d)
   f    = ((d << (13 - e_d)) >> 7) & 63
   P    = m_q * RECIP[f]                   (16 bits)
   sh   = e_q - e_d - 3
   term = P << sh  if sh >= 0,  P >> -sh otherwise
   term = min(term, 2^36 - 1)

``RECIP[f] = floor(32768 / (129 + 2f) + 0.5)``. The accumulator A is the
sum of the terms, saturated at 2^36 - 1.

Finishing, per neutral. The parameter set is forward when
``|leta + C_eta(i)| >= ETA_FWD`` and central otherwise, and gives MED
(12 bits signed, 6 fractional), IRMS (8 bits unsigned, 6 fractional) and
PTCUT.

.. code-block:: text

   if A == 0 or pT(n) < PTCUT:       w = 0
   else
     k     = msb(A)
     j     = ((A << (35 - k)) >> 29) & 63
     alpha = ((k - 12) << 6) + LOG2[j]          (12 bits signed)
     diff  = alpha - MED
     if diff <= 0:                   w = 0
     else
       x = (diff * IRMS) >> 6
       if x >= 256:                  w = CDF[16]
       else
         s = x >> 4,  u = x & 15
         w = CDF[s] + (((CDF[s+1] - CDF[s]) * u) >> 4)
   pT_out = (pT(n) * w) >> 8

``LOG2[j] = floor(64 * log2(1 + (j + 0.5) / 64) + 0.5)``. CDF is the
17-entry configurable table. Its default is
``CDF[i] = min(255, floor(256 * erf(i / (4 sqrt 2)) + 0.5))``, the
chi-square CDF of one degree of freedom at chi-square (i/4)^2. Table values
must not decrease with i. The neutral leaves with pT = pT_out and weight
w. Charged candidates pass unchanged. Invalid neutrals stay invalid.

The constant ROMs RECIP and LOG2 and the CDF defaults are generated by
scripts/gen_tables.py into rtl/tq_recip_rom.vh, rtl/tq_log2_rom.vh and
rtl/tq_cdf_defaults.vh.

tq_puppi takes the finishing parameters and the CDF from the bank of the
region's epoch on ``puppi_start`` and carries them down its pipeline with
the region (781 flip-flops). The copy keeps the four finishing lanes
reading local registers instead of the banks in tq_ctrl, and it makes the
unit independent of the banks outside ``puppi_start``, which its unit
testbench checks by driving new banks for every region.

4.6 tq_outsort
--------------

A region's candidates are its valid core charged candidates and its valid
core neutrals with pT > 0. Their global index g is the charged index
(0 to N_trk - 1), then N_trk + neutral slot. Candidate a beats b when
pT(a) > pT(b), or the pT are equal and g(a) < g(b). The rank of a
candidate is the number of candidates that beat it, so ranks are unique.
Ranks 0 to 17 go to the output slots, and the rest are counted as
truncated (``out_stat_trunc`` per region).

The output word of a candidate is given in the interface specification,
section "Candidate word". Its coordinates are converted back with section
2.2. A charged candidate's weight field is 255 when its vertex flag is set
and 0 otherwise.

4.7 tq_ctrl
-----------

tq_ctrl holds the frame counter, the event, BX and orbit counters, the
alignment state, the latency scheduler, the configuration banks and the
APB register file with status.

Alignment. While unaligned, nothing is accepted on any link. The block
aligns on the first header beat with the orbit-start flag on the reference
port (REF_PORT, default s_trk0). That event is event 0 and its header
beats are cycle 0. From then on a new event starts every 48 cycles, and
the expected header of each port follows the counters:

.. code-block:: text

   aligning event:  bx = header BX, orbit_bx = bx, pos = 0
   next event:      if pos + 1 == ORBIT_LEN:  pos = 0, bx = orbit_bx, orbit flag 1
                    else:                     pos = pos + 1, bx = (bx + 6) mod 4096, flag 0

Scheduler. Every strobe of section 3 is issued for every event from the
aligning one on, at its fixed cycle, so the unit pipelines run whatever the
links carry.

Configuration. Two snapshot banks feed every unit, and each stage reads
the bank of its own region's epoch. At the start of an event that begins
an orbit (the aligning event included), when COMMIT is set, the staging
registers are copied into the bank not in use, the epoch flips and COMMIT
clears. Without COMMIT the banks and the epoch stay. The copy is made on cycle 1
of the event (``ing_hdr``), so the event's tag already carries the new
epoch, and the bank holds its new values from cycle 2. No unit reads an
event's configuration before its cycle 2. Both banks and the
staging registers take their defaults when aresetn and presetn are low
together. The minimum orbit length of 4 events keeps a bank unchanged until
the last stage has finished with it, because L is less than 4 x 48 cycles.
The register-level rules are in the interface specification.

Output header. tq_ctrl keeps the per-event status of the events in flight
(BX, orbit flag, epoch, event number, link error, input truncation, frozen
z0 and missing flag) and presents the header word on cycle 132.

5 Invariants
============

The following hold for every event and are checked by the testbench.

* The output header leaves exactly L = 133 cycles after the input header.
* Each routed track appears exactly once per region as a charged
  candidate, or is counted as dropped.
* Neutral residuals are never negative.
* Output is pT non-increasing within a region.
