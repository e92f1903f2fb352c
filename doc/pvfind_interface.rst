.. ============================================================================
.. pvfind_interface.rst : tq_pvfind interface specification
.. ============================================================================

=====================================
tq_pvfind interface specification
=====================================

1 Overview
==========

tq_pvfind finds the primary vertex of every event of one detector sector.
It reads the three track links that tq_pfc reads and sends at most one
vertex word per event on m_vtx, exactly L_V cycles after the event's input
header, with L_V = 63 at full size. The layout build, with 32 bins, has
L_V = 64, and the LATENCY register gives the value of the build. The word is the one tq_pfc takes on its vertex link.
A new event arrives every 48 cycles. No stream has TREADY, so nothing is
ever stalled. Configuration and status are on an APB4 slave. Everything is
synchronous to clk. The arithmetic behind the vertex word is in the design
specification (tq_pvfind design specification).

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
m_vtx_tvalid                1      out   Vertex stream
m_vtx_tdata                 64     out   Zero whenever tvalid is low
m_vtx_tlast                 1      out   Set with every word
psel, penable, pwrite       1      in    APB4
paddr                       12     in
pwdata                      32     in
pstrb                       4      in
pprot                       3      in    Ignored
prdata                      32     out
pready                      1      out
pslverr                     1      out
==========================  =====  ====  ==============================================

The link index used by the per-link status and by REF_PORT is 0 to 2 for
s_trk0..2.

3 Track links
=============

3.1 Framing
-----------

The track links are tq_pfc's track links (tarqeq-pfc interface
specification, section "Link framing"). Each link carries one packet per
event. The header beat (tvalid and tuser set) is presented on cycle 0 of
the event, on every link on the same cycle. Up to 47 track beats (tvalid
set, tuser clear) follow on cycles 1 to 47 with any gaps, and the last beat
of the packet has tlast set. An empty packet is a header beat with tlast
set. The next event's header follows on cycle 48.

The header beat is laid out as follows.

=======  ======  ===================================================
Bits     Field   Meaning
=======  ======  ===================================================
11:0     BX      Bunch-crossing number of the event
12       ORBIT   Set on the first event of an orbit
63:13            Ignored
=======  ======  ===================================================

A track beat is laid out as follows. Other bits are ignored.

=======  ======  ===================================================
Bits     Field   Meaning
=======  ======  ===================================================
13:0     PT      pT, unsigned, 0.25 GeV
25:14    ETA     Global eta, signed, pi/720
46:37    Z0      Track z0, signed
=======  ======  ===================================================

3.2 Framing checks
------------------

Once aligned, the block checks each link on every cycle of the frame with
the rules below, in the order given. They are tq_pfc's rules, so a beat
that tq_pfc drops is dropped here too. The link's state at cycle 0 is
decided by its header, and errors are counted per link.

===========  =========================================  ===================================
Cycle        Beat                                       Outcome
===========  =========================================  ===================================
0            Header                                     Packet open (closed if tlast set).
                                                        BX or ORBIT different from the
                                                        counters' values: alignment error
0            Anything else, or no beat                  Protocol error, link dropped
                                                        for the frame
1 to 47      Header                                     Protocol error unless already
                                                        dropped, link dropped for the frame
1 to 47      Track, packet open                         Accepted, tlast closes the packet
1 to 47      Track, packet closed                       Protocol error, beat dropped
1 to 47      Track, link dropped                        Beat dropped, not counted
47           Packet still open after the beat           Protocol error (tlast missing)
===========  =========================================  ===================================

A link has at most one protocol error per cycle. Tracks accepted before a
link is dropped are kept. An alignment error is counted and made sticky,
and the event's tracks on that link are still used. tuser, tlast and tdata
are ignored on a cycle where tvalid is low.

4 Alignment and counters
========================

After aresetn or a resync the block is unaligned, ignores its links and
sends nothing. It aligns on the first cycle on which the link selected by
REF_PORT, as read on the next cycle, shows tvalid, tuser and the ORBIT bit
together. That cycle is cycle 0 of event 0, the aligning event, which is
processed and checked like every later one. From then on an event starts
every 48 cycles and the counters advance as follows, with ORBIT_LEN taken
from the configuration bank of the current epoch.

.. code-block:: text

   aligning event:  bx = header BX, orbit_bx = bx, pos = 0, event = 0, orbit = 0
   next event:      event = event + 1
                    if pos + 1 == ORBIT_LEN:  pos = 0, bx = orbit_bx, orbit = orbit + 1
                    else:                     pos = pos + 1, bx = (bx + 6) mod 4096

An event starts an orbit when its pos is 0, and its header is expected to
carry bx and that ORBIT flag. The counters never follow the input headers
after alignment. The BX of every event is taken from the counters on the
event's cycle 1 and travels with the event to its vertex word.

5 Vertex word
=============

For every aligned event the block either presents one vertex word on
m_vtx on cycle L_V of the event, with tvalid and tlast set, or presents
nothing on that cycle. m_vtx tvalid is low on every other cycle. The word
is laid out as follows.

=======  ======  ===================================================
Bits     Field   Meaning
=======  ======  ===================================================
11:0     BX      bx of the counters for the event
21:12    Z0      Vertex z0, signed, track z0 units
37:22    SUM     Peak window sum, 0.25 GeV, saturated at 65535
63:38            Zero
=======  ======  ===================================================

No word is sent when the event's peak window sum is zero or below
PEAK_MIN, and the event is counted by NO_VTX. Z0 and SUM are defined in
the design specification, section "Peak search". Bits 21:0 are tq_pfc's
vertex word, so m_vtx can drive tq_pfc's s_vtx directly or through up to
nine register stages.

6 Resets
========

Both resets are synchronous and active low. Their effects are given in the
table below.

===================  ===================================================
Reset                Effect
===================  ===================================================
aresetn alone        The first clock edge that samples aresetn low clears
                     every datapath pipeline, both histograms and the
                     output register, so m_vtx tvalid is low from the next
                     cycle. A word presented on the first reset cycle is
                     sent and is correct. The links are ignored and the
                     block is unaligned until the next orbit-start header
                     on the REF_PORT link after aresetn rises. Staging
                     registers, banks, epoch, sticky bits and counters keep
                     their values. EVENT, ORBIT and the alignment state
                     restart.
presetn alone        The staging registers, CTRL and REF_PORT take their
                     defaults and status is cleared. pready is low while
                     presetn is low. The datapath keeps running on its
                     banks.
Both together        As both above, and both banks take the defaults with
                     epoch 0.
===================  ===================================================

At power-up both resets must be low together on at least one clock edge,
because only then do the banks and the epoch take their defaults.

An APB access or a link header on the first cycle after either reset ends
is handled normally. A software resync acts as aresetn on the datapath for
one cycle.

7 Registers
===========

The register file sits on the APB4 slave and is clocked by clk. It holds
the staging copy of the configuration, the commit and command bits, the
alignment reference and the status of the block. The configuration that
the datapath uses lives in two banks behind the staging copy and is not
visible on APB. The layout is also delivered as a C header
(sw/tq_pvfind_regs.h), generated from the same table as this section by
scripts/gen_regs.py. Every counter resets to zero.

7.1 Bus behaviour
-----------------

Addresses are 12-bit byte addresses of 32-bit words, and paddr[1:0] is
ignored. Every access takes exactly one wait state. pready is low on the
first cycle of the access phase and high on the second, which completes the
access. pstrb selects the bytes written, and bytes not selected keep their
value. pprot is ignored. prdata is zero except on the completing cycle of
a read.

A read returns the value that the register held on the first cycle of its
access phase, which for an access restarted by presetn is the first cycle
with presetn high. A write takes effect at the end of its completing cycle.
pslverr is raised with pready, and only then, in the cases listed below. A
write that raises pslverr changes nothing.

=================================================  ==========================
Access                                             pslverr
=================================================  ==========================
Read or write of an unmapped offset                Set, read data zero
Write to a register of access type RO              Set
Write to an ST register while COMMIT is set        Set
Write of WINDOW outside 1 to 4                     Set
Write of ORBIT_LEN below 4                         Set
Write of REF_PORT above 2                          Set
Any other access                                   Clear
=================================================  ==========================

The limits apply to the field value after the byte strobes are applied.

7.2 Register map
----------------

The registers are listed in the table below. The access types are RO, RW,
ST (staging copy of a configuration item) and W1C (write one to clear).
Bits not listed read as zero and are ignored on writes.

===========  ==========  ======  ==========  ================================================
Offset       Register    Access  Reset       Description
===========  ==========  ======  ==========  ================================================
0x000        ID          RO      0x54515056  Block identification
0x004        LATENCY     RO      0x0000003F  Input header to vertex word, cycles
0x008        CTRL        RW      0x00000000  Commit and commands
0x00C        REF_PORT    RW      0x00000000  Alignment reference link
0x010        STATE       RO      0x00000000  Frame state
0x014        EVENT       RO      0x00000000  Newest event number
0x018        ORBIT       RO      0x00000000  Orbit number of the newest event
0x01C        ERR         W1C     0x00000000  Sticky status bits
0x020        VERSION     RO      0x00000100  Release
0x100        PT_MIN      ST      0x00000008  Smallest selected track pT
0x104        PT_MAX      ST      0x00000200  Largest track weight
0x108        ETA_MAX     ST      0x00000226  Largest selected eta magnitude
0x10C        WINDOW      ST      0x00000003  Peak window width in bins
0x110        PEAK_MIN    ST      0x00000001  Smallest peak sum that gives a word
0x114        ORBIT_LEN   ST      0x00000252  Orbit length in events
0x200-0x220  COUNT[i]    W1C                 Status counter i, write 1 to bit 0 to clear
===========  ==========  ======  ==========  ================================================

The fields of the registers are given in the table below.

==========  =====  =========  ===================================================
Register    Bits   Field      Meaning
==========  =====  =========  ===================================================
ID          31:0   ID         ASCII TQPV
LATENCY     31:0   L          Latency L_V of the build
CTRL        0      COMMIT     Staging copy pending, cleared by the snapshot
CTRL        1      RESYNC     Write 1 to clear the datapath and re-align, reads 0
CTRL        2      CLEAR      Write 1 to clear every counter and ERR bit, reads 0
REF_PORT    1:0    PORT       Link index used at the next alignment, 0 to 2
STATE       0      EPOCH      Epoch of the newest event
STATE       1      ALIGNED    Block aligned
EVENT       31:0   EVENT      Event number, 0 at the aligning event
ORBIT       31:0   ORBIT      Orbit starts since the aligning event
ERR         8:0    ERR[i]     Counter i has counted
VERSION     15:8   MAJOR      1
VERSION     7:0    MINOR      0
PT_MIN      13:0   PT_MIN     0.25 GeV
PT_MAX      13:0   PT_MAX     0.25 GeV
ETA_MAX     11:0   ETA_MAX    pi/720, unsigned
WINDOW      2:0    W          Bins, 1 to 4
PEAK_MIN    15:0   PEAK_MIN   0.25 GeV
ORBIT_LEN   9:0    ORBIT_LEN  At least 4
==========  =====  =========  ===================================================

7.3 Configuration staging and commit
------------------------------------

Software writes the ST registers, which form the staging copy, and then
sets COMMIT. The snapshot is taken on cycle 1 of the next event that starts
an orbit by the block's own counters, including the aligning event after a
reset or a resync. The ORBIT bit of an input header never causes a
snapshot. On that cycle, when COMMIT is set, the staging copy is copied
into the bank not in use, the epoch flips to that bank and COMMIT clears.
That event and every later one carry the new epoch. Without COMMIT the
banks and the epoch stay as they are. Every item an event uses (the track
cuts, the window, PEAK_MIN) comes from the bank of its own epoch.
ORBIT_LEN is read from the bank of the current epoch, so a new orbit length
applies from the orbit that takes the snapshot.

The bank of the current epoch is never written. Because an orbit has at
least 4 events and L_V is less than four frames, the bank replaced by a
snapshot is no longer used by any event in flight.

The rules below settle requests that meet on one cycle.

* The snapshot decision uses COMMIT as it was before cycle 1.
* A write to CTRL completing on the snapshot cycle takes effect after the
  snapshot. A COMMIT set on that cycle waits for the next orbit start, and
  a COMMIT clear on that cycle does not cancel the snapshot.
* A write to an ST register is refused while COMMIT is set, so a staging
  write completing on the snapshot cycle is refused. A staging write
  completing on the next cycle is accepted. Software clears COMMIT to
  cancel a pending update.

REF_PORT is not staged. It is read on the cycle after a header beat, so a
write that completes on the header's own cycle applies to that header.

7.4 Status
----------

Every status counter is 32 bits wide, saturates at 2^32 - 1 and is cleared
by a write with bit 0 set in byte 0, or by CTRL.CLEAR. Bit i of ERR is set
on every cycle that counter i increments and stays set until a one is
written to it or CTRL.CLEAR is written. The counters are listed in the
table below with the cycle on which each increment reaches its counter.

=====  ======  ==========  ===========================================  ==========================
Index  Offset  Counter     Counts                                       Cycle of the increment
=====  ======  ==========  ===========================================  ==========================
0      0x200   ALIGN_TRK0  Alignment errors on s_trk0                   2
1      0x204   ALIGN_TRK1  Alignment errors on s_trk1                   2
2      0x208   ALIGN_TRK2  Alignment errors on s_trk2                   2
3      0x20C   PROTO_TRK0  Protocol errors on s_trk0                    Cycle of the beat + 2
4      0x210   PROTO_TRK1  Protocol errors on s_trk1                    Cycle of the beat + 2
5      0x214   PROTO_TRK2  Protocol errors on s_trk2                    Cycle of the beat + 2
6      0x218   NO_VTX      Events without a vertex word                 L_V + 1
7      0x21C   VTX_SENT    Vertex words sent                            L_V + 1
8      0x220   TRK_SEL     Selected tracks                              Cycle of the beat + 3
=====  ======  ==========  ===========================================  ==========================

TRK_SEL adds the number of tracks selected on a cycle, up to 3. The other
counters add one per occurrence. A tlast-missing error is counted on
cycle 47 + 2. An increment that reaches its counter on cycle c is seen by a
read whose access phase starts on cycle c + 1 or later. An increment that
reaches a counter on a cycle with presetn low is lost, and so is one still
in the datapath when aresetn or a resync clears it. A word sent on the
first cycle of aresetn is therefore not counted by VTX_SENT. An increment
that reaches its counter on the first cycle of aresetn or of a resync is
counted. A read whose access phase starts on cycle 1 of an event or later
returns that event's EVENT, ORBIT and STATE, its epoch included, and COMMIT
reads 0 from cycle 2 of the event that takes the snapshot.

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

7.5 Resets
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
aresetn is low or a resync holds the datapath, because the block is then
unaligned. A write of CTRL.RESYNC
holds the datapath in reset for the cycle after the write completes. The
block then aligns again on the next orbit-start header on the REF_PORT
link.

8 Chained use
=============

When m_vtx drives tq_pfc's vertex link and both blocks read the same track
links, every word reaches tq_pfc on cycle L_V of its event plus the
register stages between them, inside tq_pfc's vertex window of 72 cycles.
After tq_pfc alone is reset or resynced and aligns again while tq_pvfind
stays aligned, the word of the event before tq_pfc's aligning event
reaches tq_pfc with no open slot, so tq_pfc counts one VTX_UNMATCHED after
each such alignment when tq_pvfind sent a word for that event.
