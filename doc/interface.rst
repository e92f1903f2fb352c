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

A link has at most one protocol error per cycle. Objects accepted before a
link is dropped are kept. Any protocol error during an event's cycles 0 to
47 sets that event's LINK_ERR header flag. An alignment error is counted
and made sticky, and the data are still used. An accepted object outside
every region of the sector is dropped and counted as out of sector.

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
aresetn alone        The first clock edge that samples aresetn low clears
                     every datapath pipeline, vertex slot and output
                     register, so m_pf tvalid is low from the next cycle. The links are ignored and the block is
                     unaligned until the next orbit-start header on the
                     reference port after aresetn rises. Staging
                     registers, banks, epoch, sticky bits and counters keep
                     their values. The event and orbit registers and the
                     alignment state restart, as section 6 states.
presetn alone        The staging registers and COMMIT take their defaults
                     and status is cleared. pready is low while presetn is
                     low. The datapath keeps running on its banks.
Both together        As both above, and both banks take the defaults.
===================  ===================================================

At power-up both resets must be low together on at least one clock edge,
because only then do the banks and the epoch take their defaults.

An APB access or a link header on the first cycle after either reset ends
is handled normally. A software resync acts as aresetn on the datapath for
one cycle.

6 Registers
===========

The register file sits on the APB4 slave and is clocked by clk. It holds
the staging copy of the configuration, the commit and command bits, the
alignment reference and the status of the block. The configuration that the
datapath uses lives in two banks behind the staging copy and is not visible
on APB. The register layout is also delivered as a C header
(sw/tq_pfc_regs.h), generated from the same table as this section by
scripts/gen_regs.py.

6.1 Bus behaviour
-----------------

Addresses are 12-bit byte addresses of 32-bit words, and paddr[1:0] is
ignored. Every access takes exactly one wait state. pready is low on the
first cycle of the access phase and high on the second, which completes the
access. pstrb selects the bytes written, and bytes not selected keep their
value. pprot is ignored. prdata is zero except on the completing cycle of
a read.

A read returns the value that the register held on the first cycle of its
access phase, which for an access restarted by presetn is the first cycle
with presetn high. A write takes effect at the end of its completing cycle,
so a read issued afterwards returns the new value. pslverr is raised with
pready, and only then, in the cases listed below. A write that raises
pslverr changes nothing.

=================================================  ==========================
Access                                             pslverr
=================================================  ==========================
Read or write of an unmapped offset                Set, read data zero
Write to a register of access type RO              Set
Write to an ST register while COMMIT is set        Set
Write to CONE_LINK or CONE_PUPPI breaking a limit  Set
Write of ORBIT_LEN below 4                         Set
Any other access                                   Clear
=================================================  ==========================

The cone limits and the ORBIT_LEN minimum apply to the field values after
the byte strobes are applied.

6.2 Register map
----------------

The registers are listed in the table below. The access types are RO (read
only), RW (read and write), ST (staging copy of a configuration item, read
and write) and W1C (write one to clear). Bits not listed read as zero and
are ignored on writes. Signed fields are two's complement in their own
width and are not sign-extended on reads.

===========  ==========  ======  ==========  ================================================
Offset       Register    Access  Reset       Description
===========  ==========  ======  ==========  ================================================
0x000        ID          RO      0x54515046  Block identification
0x004        LATENCY     RO      0x00000085  Input header to output header, cycles
0x008        CTRL        RW      0x00000000  Commit and commands
0x00C        REF_PORT    RW      0x00000000  Alignment reference port
0x010        STATE       RO      0x00000000  Frame state
0x014        EVENT       RO      0x00000000  Newest event number
0x018        ORBIT       RO      0x00000000  Orbit number of the newest event
0x01C        ERR         W1C     0x00000000  Sticky status bits
0x020        VERSION     RO      0x00000100  Release number
0x100        PHI_CTR     ST      0x00000000  Sector phi centre P
0x104        CONE_LINK   ST      0x00080C18  Link cone radii
0x108        CONE_PUPPI  ST      0x00004002  PUPPI cone radii
0x10C        Z0_WIN      ST      0x00000014  Vertex window
0x110        Z0_DEF      ST      0x00000000  Default vertex z0
0x114        EM_THR      ST      0x00000008  Photon threshold
0x118        ETA_FWD     ST      0x000001F4  Forward boundary on the eta magnitude
0x11C        C_MED       ST      0x00000040  Central PUPPI median
0x120        C_IRMS      ST      0x00000020  Central PUPPI inverse RMS
0x124        C_PTCUT     ST      0x00000004  Central PUPPI pT cut
0x128        F_MED       ST      0x00000040  Forward PUPPI median
0x12C        F_IRMS      ST      0x00000020  Forward PUPPI inverse RMS
0x130        F_PTCUT     ST      0x00000008  Forward PUPPI pT cut
0x134        ORBIT_LEN   ST      0x00000252  Orbit length in events
0x140-0x17C  RES[i]      ST                  Resolution LUT entry i, reset 8 + 10 i
0x180-0x1C0  CDF[i]      ST                  Chi-square CDF entry i, reset from the CDF table
0x200-0x264  COUNT[i]    W1C                 Status counter i, write 1 to bit 0 to clear
===========  ==========  ======  ==========  ================================================

The fields of the registers are given in the table below.

==========  =====  =========  ===================================================
Register    Bits   Field      Meaning
==========  =====  =========  ===================================================
ID          31:0   ID         ASCII TQPF
LATENCY     31:0   L          Latency L
CTRL        0      COMMIT     Staging copy pending, cleared by the snapshot
CTRL        1      RESYNC     Write 1 to clear the datapath and re-align, reads 0
CTRL        2      CLEAR      Write 1 to clear every counter and ERR bit, reads 0
REF_PORT    2:0    PORT       Port index used at the next alignment
STATE       0      EPOCH      Epoch of the newest event
STATE       1      ALIGNED    Block aligned
EVENT       31:0   EVENT      Event number, 0 at the aligning event
ORBIT       31:0   ORBIT      Orbit starts since the aligning event
ERR         25:0   ERR[i]     Counter i has counted
VERSION     15:8   MAJOR      Major release
VERSION     7:0    MINOR      Minor release
PHI_CTR     10:0   PHI_CTR    Signed, pi/720
CONE_LINK   6:0    R_HAD      Hadronic cone
CONE_LINK   14:8   R_EM       EM cone
CONE_LINK   22:16  R_MU       Muon cone
CONE_PUPPI  6:0    R_PMIN     Inner radius, at least 1
CONE_PUPPI  14:8   R_PMAX     Outer radius
Z0_WIN      9:0    Z0_WIN     Track z0 units
Z0_DEF      9:0    Z0_DEF     Signed, track z0 units
EM_THR      13:0   EM_THR     0.25 GeV
ETA_FWD     10:0   ETA_FWD    pi/720
C_MED       11:0   MED        Signed, 6 fractional bits
C_IRMS      7:0    IRMS       6 fractional bits
C_PTCUT     13:0   PTCUT      0.25 GeV
F_MED       11:0   MED        Signed, 6 fractional bits
F_IRMS      7:0    IRMS       6 fractional bits
F_PTCUT     13:0   PTCUT      0.25 GeV
ORBIT_LEN   9:0    ORBIT_LEN  At least 4
RES[i]      11:0   RES        0.25 GeV
CDF[i]      7:0    CDF        w/256
==========  =====  =========  ===================================================

6.3 Configuration staging and commit
------------------------------------

Software writes the ST registers, which form the staging copy, and then
sets COMMIT. The snapshot is taken on the ing_hdr cycle (cycle 1) of the
next event that begins an orbit, including the aligning event after a
reset or a resync. On that cycle, when COMMIT is set, the staging copy is
copied into the bank not in use, the epoch flips to that bank and COMMIT
clears. That event's tag and output header carry the new epoch, and the
copied bank holds the new values from cycle 2 of the event. Without COMMIT
the banks and the epoch stay as they are, so a table rewritten over several
orbit starts is never used half written. ORBIT_LEN is read from the bank of
the current epoch, so a new orbit length applies from the orbit that takes
the snapshot.

The bank of the current epoch is never written. Because the orbit has at
least 4 events and L is less than four frames, the bank replaced by a
snapshot is no longer used by any event in flight.

The rules below settle requests that meet on one cycle.

* The snapshot decision uses COMMIT as it was before the ing_hdr cycle.
* A write to CTRL completing on the snapshot cycle takes effect after the
  snapshot. A COMMIT set on that cycle waits for the next orbit start, and
  a COMMIT clear on that cycle does not cancel the snapshot.
* A write to an ST register is refused while COMMIT is set, so a staging
  write completing on the snapshot cycle is refused. A staging write
  completing on the next cycle is accepted. Software clears COMMIT to
  cancel a pending update.

Writes are checked against every cone limit of the design specification
(section "Cone limits"), with the other radii taken from the staging copy.
R_PMIN must also be at least 1 and at most R_PMAX. The three link radii sit
in one register, so they can be changed together in one write. The CDF
entries must not decrease with the index, which is not checked.

REF_PORT is not staged. It is read on the cycle after a header beat, so a
write that completes on the header's own cycle applies to that header.

6.4 Status
----------

Every status counter is 32 bits wide, saturates at 2^32 - 1 and is cleared
by a write with bit 0 set in byte 0, or by CTRL.CLEAR. Bit i of ERR is set
on every cycle that counter i increments and stays set until a one is
written to it or CTRL.CLEAR is written. The counters and their offsets are
listed in the table below.

=====  ======  =============  ============================================
Index  Offset  Counter        Counts
=====  ======  =============  ============================================
0      0x200   DROP_TRK       Tracks dropped from full lists
1      0x204   DROP_HAD       Hadronic clusters dropped from full lists
2      0x208   DROP_EM        EM clusters dropped from full lists
3      0x20C   DROP_MU        Muons dropped from full lists
4      0x210   OUT_TRUNC      Core candidates ranked past the output slots
5      0x214   VTX_MISS       Events without a stored vertex word
6      0x218   VTX_LATE       Vertex words after their window
7      0x21C   VTX_UNMATCHED  Vertex words matching no open slot
8      0x220   VTX_DUP        Second vertex words for one event
9      0x224   OOS            Objects outside the sector
10     0x228   ALIGN_TRK0     Alignment errors on port 0
11     0x22C   ALIGN_TRK1     Alignment errors on port 1
12     0x230   ALIGN_TRK2     Alignment errors on port 2
13     0x234   ALIGN_HAD0     Alignment errors on port 3
14     0x238   ALIGN_HAD1     Alignment errors on port 4
15     0x23C   ALIGN_EM0      Alignment errors on port 5
16     0x240   ALIGN_EM1      Alignment errors on port 6
17     0x244   ALIGN_MU       Alignment errors on port 7
18     0x248   PROTO_TRK0     Protocol errors on port 0
19     0x24C   PROTO_TRK1     Protocol errors on port 1
20     0x250   PROTO_TRK2     Protocol errors on port 2
21     0x254   PROTO_HAD0     Protocol errors on port 3
22     0x258   PROTO_HAD1     Protocol errors on port 4
23     0x25C   PROTO_EM0      Protocol errors on port 5
24     0x260   PROTO_EM1      Protocol errors on port 6
25     0x264   PROTO_MU       Protocol errors on port 7
=====  ======  =============  ============================================

The drop counters add the drop counts reported by tq_ingress for each
event, OUT_TRUNC adds the per-region truncation counts and OOS adds the
number of out-of-sector objects of each cycle. The other counters add one
per occurrence.

Each increment reaches its counter a fixed number of cycles after its
cause, as the table below gives. An increment that reaches a counter on a
cycle with presetn low is lost, and so is one still in the datapath when
aresetn or a resync clears it. An increment that reaches its counter on the
first cycle of aresetn or of a resync is counted.

=========================  ==================================================
Counter                    Cycle of the increment
=========================  ==================================================
ALIGN, PROTO               Port cycle of the beat (or of cycle 0 or 47) + 2
OOS                        Port cycle of the object + 3
VTX_LATE, _UNMATCHED, DUP  Port cycle of the vertex word + 2
DROP_*                     Cycle 51 of the event
VTX_MISS                   Cycle 75 of the event
OUT_TRUNC                  Cycle 126 + 8r of the event, for region r
=========================  ==================================================

EVENT, ORBIT and STATE.EPOCH show the newest event from its ing_hdr cycle
on, and STATE.ALIGNED is set from cycle 2 of the aligning event. ORBIT
counts the orbit starts after the aligning event, which is orbit 0.

The outcome of requests that meet on one counter or ERR bit in one cycle
is given in the table below.

==================================  ========================================
Requests on the same cycle          Outcome
==================================  ========================================
Read and increment                  The read returns the value before the
                                    increment
Clear and increment                 The counter holds the increment's amount
Clear of an ERR bit and its set     The bit stays set
==================================  ========================================

6.5 Resets
----------

The effect of each reset on the registers is given in the table below.
A reset acts on the cycles it is low and takes effect at the end of each.

==================  ========================================================
Reset               Registers
==================  ========================================================
presetn alone       Staging copy, CTRL, REF_PORT, counters and ERR take
                    their reset values. pready stays low while presetn is
                    low, and an access held in its access phase restarts
                    when presetn rises. It completes on the second cycle
                    with presetn high, a read returns the value after the
                    reset and a write takes effect after it. Banks and
                    epoch are kept.
aresetn alone       STATE.ALIGNED, EVENT and ORBIT are cleared and the block
                    is unaligned. Staging copy, CTRL, REF_PORT, banks, epoch
                    and status are kept, and APB accesses complete normally.
Both together       As both above, and both banks take the reset values of
                    the ST registers with epoch 0.
==================  ========================================================

A snapshot that is due on the first cycle of presetn is still taken,
because COMMIT clears at the end of that cycle. No snapshot is taken while
aresetn is low or a resync holds the datapath, so COMMIT stays set for the
next alignment. A write of CTRL.RESYNC holds the datapath in reset for the
cycle after the write completes. The block then aligns again on the next
orbit-start header on the REF_PORT port.
