.. ============================================================================
.. interface.rst : tarqeq-pfc interface specification
.. ============================================================================

=====================================
tarqeq-pfc interface specification
=====================================

1 Overview
==========

tq_pfc takes one event every 48 cycles on eight object links and one
vertex link, and returns a fixed 48-beat frame per event on three
candidate streams, exactly L = 133 cycles after the event's input header.
No stream has TREADY, so nothing is ever stalled. Configuration and status
are on an APB4 slave. Everything is synchronous to clk. The arithmetic
behind the candidate words is in the design specification (tarqeq-pfc
design specification).

2 Ports
=======

The ports are listed in the table below.

==========================  =====  ====  ==============================================
Port                        Width  Dir   Description
==========================  =====  ====  ==============================================
clk                         1      in    Clock, 320 MHz
aresetn                     1      in    Datapath reset, active low, synchronous
presetn                     1      in    Register file reset, active low, synchronous
s_trk0..2_tvalid            1      in    Track links
s_trk0..2_tdata             64     in
s_trk0..2_tlast             1      in
s_trk0..2_tuser             1      in    Header beat marker
s_had0..1_*                        in    Hadronic cluster links, as the track links
s_em0..1_*                         in    EM cluster links, as the track links
s_mu_*                             in    Muon link, as the track links
s_vtx_tvalid                1      in    Vertex link
s_vtx_tdata                 64     in
s_vtx_tlast                 1      in    Set on every vertex word, not checked
m_pf0..2_tvalid             1      out   Candidate streams
m_pf0..2_tdata              64     out   Zero whenever tvalid is low
m_pf0..2_tlast              1      out   Beat 46 of the frame
m_pf0..2_tuser              1      out   Beat 0 of the frame (header)
psel, penable, pwrite       1      in    APB4
paddr                       12     in
pwdata                      32     in
pstrb                       4      in
pprot                       3      in    Ignored
prdata                      32     out
pready                      1      out
pslverr                     1      out
==========================  =====  ====  ==============================================

The port index used by the per-port status and by REF_PORT is 0 to 2 for
s_trk0..2, 3 and 4 for s_had0..1, 5 and 6 for s_em0..1, and 7 for s_mu.

3 Link framing
==============

3.1 Object links
----------------

Each object link carries one packet per event. The header beat
(tvalid and tuser set) is presented on cycle 0 of the event, on every
link on the same cycle. Up to 47 object beats (tvalid set, tuser clear)
follow on cycles 1 to 47, with any gaps, and the last beat of the packet
has tlast set. An empty packet is a header beat with tlast set. The next
event's header follows on cycle 48.

The header beat is laid out as follows.

=======  ======  ===================================================
Bits     Field   Meaning
=======  ======  ===================================================
11:0     BX      Bunch-crossing number of the event
12       ORBIT   Set on the first event of an orbit
63:13            Ignored
=======  ======  ===================================================

3.2 Object word
---------------

Every object beat holds one object, laid out as follows. Unused bits are
ignored.

=======  ======  ===================================================
Bits     Field   Meaning
=======  ======  ===================================================
13:0     PT      pT, unsigned, 0.25 GeV
25:14    ETA     Global eta, signed, pi/720
36:26    PHI     Global phi, signed, pi/720, -720 to 719
46:37    Z0      Track z0, signed (tracks only)
=======  ======  ===================================================

3.3 Framing checks
------------------

Once aligned, the block checks each object link on every cycle of the
frame with the rules below, in the order given. The link's state at cycle
0 is decided by its header, and errors are counted per port.

===========  =========================================  ===================================
Cycle        Beat                                       Outcome
===========  =========================================  ===================================
0            Header                                     Packet open (closed if tlast set).
                                                        BX or ORBIT different from the
                                                        expected values: alignment error
0            Anything else, or no beat                  Protocol error, link dropped
                                                        for the frame
1 to 47      Header                                     Protocol error unless already
                                                        dropped, link dropped for the frame
1 to 47      Object, packet open                        Accepted, tlast closes the packet
1 to 47      Object, packet closed                      Protocol error, beat dropped
1 to 47      Object, link dropped                       Beat dropped, not counted
47           Packet still open after the beat           Protocol error (tlast missing)
===========  =========================================  ===================================

A link has at most one protocol error per cycle. Any protocol error during
an event's cycles 0 to 47 sets that event's LINK_ERR header flag. An
alignment error is counted and made sticky, and the data are still used.
An accepted object outside every region of the sector is dropped and
counted as out of sector.

3.4 Vertex link
---------------

The vertex word of event N is presented once, on any cycle from 0 to 72 of
event N inclusive, and is laid out as follows.

=======  ======  ===================================================
Bits     Field   Meaning
=======  ======  ===================================================
11:0     BX      BX of the event
21:12    Z0      Primary vertex z0, signed, track z0 units
=======  ======  ===================================================

Vertex words arrive in event order. A word on cycle 72 of event N is used
for N. A word for N on cycle 73 or later is late. Without a stored word by
cycle 72 the event uses the default z0 with the VTX_MISS flag. The full
outcome table is in the design specification, section "tq_vtxassoc".

4 Output frame
==============

Every stream sends one 48-beat frame per event. Beat b of the frame is
presented on cycle L + b of the event, with L = 133.

================  ========  =====  =====  =========================================
Beat              tvalid    tuser  tlast  Content
================  ========  =====  =====  =========================================
0                 1         1      0      Header word, the same on all streams
8r + 1 to 8r + 6  1         0      0      Region r, rank k at beat 1 + 8r + k/3
                                          on stream k mod 3, or a null word
8r + 7, 8r + 8    0         0      0      Idle (r = 0 to 4)
46                1         0      1      Region 5, last candidate beat
47                0         0      0      Idle
================  ========  =====  =====  =========================================

A null word is all zero with tvalid set. Within a region, ranks follow pT
from highest to lowest with the fixed tie-break of the design
specification, so a region's candidates are pT non-increasing in rank
order. Streams show tvalid low outside frames, before the first aligned
event and while aresetn is low.

4.1 Header word
---------------

The header word is laid out as follows.

=======  ==========  ===================================================
Bits     Field       Meaning
=======  ==========  ===================================================
11:0     BX          BX expected for the event by the counters
12       ORBIT       Event starts an orbit
13       VTX_MISS    No vertex word stored, default z0 used
14       IN_TRUNC    At least one object list overflowed
15       LINK_ERR    A protocol error on any object link
16       EPOCH       Configuration epoch of the event
26:17    Z0          Vertex z0 used for the event
31:27                Zero
63:32    EVENT       Event number, 0 at the aligning event
=======  ==========  ===================================================

4.2 Candidate word
------------------

A candidate word is laid out as follows.

=======  ==========  ===================================================
Bits     Field       Meaning
=======  ==========  ===================================================
13:0     PT          Track pT for charged, weighted pT for neutral
25:14    ETA         Global eta
36:26    PHI         Global phi
39:37    ID          1 charged hadron, 2 electron, 3 muon,
                     4 neutral hadron, 5 photon
47:40    WEIGHT      PUPPI weight, w/256 (charged: 255 when VTX is set)
48       VTX         Charged candidate inside the z0 window
58:49    Z0          Track z0 (charged), zero for neutrals
63:59                Zero
=======  ==========  ===================================================

5 Resets
========

Both resets are synchronous and active low. Their effects are given in
the table below.

===================  ===================================================
Reset                Effect
===================  ===================================================
aresetn alone        On its first cycle, every datapath pipeline, vertex
                     slot and output register is cleared, and m_pf tvalid
                     goes low. The links are ignored and the block is
                     unaligned until the next orbit-start header on the
                     reference port after aresetn rises. Staging
                     registers, banks, epoch and status keep their values.
presetn alone        The staging registers and COMMIT take their defaults
                     and status is cleared. pready is low while presetn is
                     low. The datapath keeps running on its banks.
Both together        As both above, and both banks take the defaults.
===================  ===================================================

An APB access or a link header on the first cycle after either reset ends
is handled normally. A software resync acts as aresetn on the datapath for
one cycle.

6 Registers
===========

The register map and the APB behaviour are given in this section.
