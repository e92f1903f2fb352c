.. ============================================================================
.. jetmet_interface.rst : tq_jetmet interface specification
.. ============================================================================

=====================================
tq_jetmet interface specification
=====================================

1 Overview
==========

tq_jetmet finds seeded-cone jets and the missing transverse energy of one
detector sector. It reads the three candidate streams of tq_pfc, or of any
source that sends the same frame, and returns one 48-beat frame per event
on one output stream, exactly L_J = 150 cycles after the event's input
header. A new event arrives every 48 cycles. No stream has TREADY, so
nothing is ever stalled. Configuration and status are on an APB4 slave.
Everything is synchronous to clk. The arithmetic behind the output words is
in the design specification (tq_jetmet design specification).

2 Ports
=======

The ports are listed in the table below.

==========================  =====  ====  ==============================================
Port                        Width  Dir   Description
==========================  =====  ====  ==============================================
clk                         1      in    Clock, 320 MHz
aresetn                     1      in    Datapath reset, active low, synchronous
presetn                     1      in    Register file reset, active low, synchronous
s_pf0..2_tvalid             1      in    Candidate streams
s_pf0..2_tdata              64     in
s_pf0..2_tlast              1      in    Beat 46 of the frame
s_pf0..2_tuser              1      in    Beat 0 of the frame (header)
m_jet_tvalid                1      out   Jet and missing-energy stream
m_jet_tdata                 64     out   Zero whenever tvalid is low
m_jet_tlast                 1      out   Beat 14 of the frame
m_jet_tuser                 1      out   Beat 0 of the frame (header)
psel, penable, pwrite       1      in    APB4
paddr                       12     in
pwdata                      32     in
pstrb                       4      in
pprot                       3      in    Ignored
prdata                      32     out
pready                      1      out
pslverr                     1      out
==========================  =====  ====  ==============================================

3 Input frame
=============

3.1 Frame
---------

The input frame is the output frame of tq_pfc (tarqeq-pfc interface
specification, section "Output frame"). Beat b of an event is presented on
cycle b of the event, on all three streams together. The beats are given in
the table below.

================  ======  =====  =====  ========================================
Beat              tvalid  tuser  tlast  Content
================  ======  =====  =====  ========================================
0                 1       1      0      Header word
8r + 1 to 8r + 6  1       0      0      Region r (0 to 5), rank k on stream
                                        k mod 3 at beat 8r + 1 + k/3
46                1       0      1      Region 5, last candidate beat
8r + 7, 8r + 8    0                     Idle (r = 0 to 4)
47                0                     Idle
================  ======  =====  =====  ========================================

The candidate of region r and rank k (k = 0 to 17) has the fixed index
i = 18r + k, from 0 to 107. The index is the tie-break everywhere in the
block. A null word (all zero) is an empty slot.

3.2 Header word
---------------

The input header word is laid out as follows. Other bits are not used,
but they take part in the comparison of header words across streams.

=======  ==========  ===================================================
Bits     Field       Meaning
=======  ==========  ===================================================
11:0     BX          Bunch-crossing number of the event
12       ORBIT       Set on the first event of an orbit
13       VTX_MISS    Passed on to the output header
14       IN_TRUNC    Passed on to the output header
15       LINK_ERR    Passed on to the output header
=======  ==========  ===================================================

3.3 Candidate word
------------------

A candidate word is laid out as follows. Other bits are ignored.

=======  ==========  ===================================================
Bits     Field       Meaning
=======  ==========  ===================================================
13:0     PT          pT, unsigned, 0.25 GeV
25:14    ETA         Global eta, signed, pi/720
36:26    PHI         Global phi, signed, pi/720
47:40    WEIGHT      PUPPI weight
=======  ==========  ===================================================

A candidate contributes to the jets and to the missing energy when PT is
not zero, WEIGHT is not zero and the magnitude of ETA is at most the
ETA_MAX register of the event's configuration. Every other candidate is
ignored. PHI is taken modulo 1440 wherever it is used.

3.4 Frame checks
----------------

After alignment every stream is checked on every cycle of every frame by
the rules below. The checks of the three streams are independent.

==============  ==========================================  ==========================
Beat            Seen on the stream                          Outcome
==============  ==========================================  ==========================
0               tvalid and tuser, tlast clear               Header present
0               tvalid and tuser, tlast set                 Header present,
                                                            protocol error
0               Anything else                               Header missing
Candidate beat  tvalid set, tuser clear, tlast set exactly  Candidates taken
                on beat 46
Candidate beat  Anything else                               Protocol error, the beat
                                                            is taken as a null word
Idle beat       tvalid set                                  Protocol error, ignored
Idle beat       tvalid clear                                Nothing
==============  ==========================================  ==========================

tuser and tlast are ignored on a cycle where tvalid is low. A stream has at
most one protocol error per cycle.

The header of each stream is checked against the block's counters (section
4). A stream has an alignment error for the event when its header is
missing, when its BX or ORBIT field differs from the counters' values, or,
for s_pf1 and s_pf2, when the s_pf0 header is present and the stream's
header word differs from it in any of the 64 bits.

4 Alignment and counters
========================

After aresetn, or a resync, the block is unaligned and ignores its inputs.
It aligns on the first cycle on which s_pf0 shows tvalid, tuser and the
ORBIT bit together. That cycle is cycle 0 of event 0, the aligning event,
which is processed and checked like every later one. From then on an event
starts every 48 cycles, and the counters advance as follows, with ORBIT_LEN
taken from the configuration bank of the current epoch.

.. code-block:: text

   aligning event:  bx = header BX, orbit_bx = bx, pos = 0, event = 0, orbit = 0
   next event:      event = event + 1
                    if pos + 1 == ORBIT_LEN:  pos = 0, bx = orbit_bx, orbit = orbit + 1
                    else:                     pos = pos + 1, bx = (bx + 6) mod 4096

An event starts an orbit when its pos is 0. The counters never follow the
input headers after alignment, so a missing or wrong header changes no
output header field that comes from them.

5 Output frame
==============

Every aligned event gives exactly one frame on m_jet. Beat b of the frame
is presented on cycle L_J + b of the event, with L_J = 150.

=======  ======  =====  =====  ================================================
Beat     tvalid  tuser  tlast  Content
=======  ======  =====  =====  ================================================
0        1       1      0      Header word
1 to 12  1       0      0      Jet of rank b - 1, or a null word
13       1       0      0      px and py
14       1       0      1      Missing-energy magnitude, angle and sumET
15 - 47  0       0      0      Idle
=======  ======  =====  =====  ================================================

m_jet shows tvalid low outside frames, before the first aligned event and
while aresetn is low. tdata is zero whenever tvalid is low.

5.1 Header word
---------------

The output header word is laid out as follows.

=======  ==========  ===================================================
Bits     Field       Meaning
=======  ==========  ===================================================
11:0     BX          bx of the counters for the event
12       ORBIT       Event starts an orbit (pos is 0)
13       VTX_MISS    OR of the bit over the streams whose header is present
14       IN_TRUNC    OR of the bit over the streams whose header is present
15       LINK_ERR    OR of the bit over the streams whose header is present
16       EPOCH       Configuration epoch of the event
17       PROTO_ERR   A protocol error on any stream on cycles 0 to 47
18       ALIGN_ERR   An alignment error on any stream
19       JET_TRUNC   Jets truncated
20       JET_SAT     The pT of a jet saturated
21       MET_SAT     px, py, sumET or the magnitude saturated
31:22                Zero
63:32    EVENT       Event number, 0 at the aligning event
=======  ==========  ===================================================

5.2 Jet word
------------

The jet of rank q (q = 0 to 11) is sent on beat q + 1 when it exists and
its pT is at least JET_THR. Otherwise the beat carries a null word. The jet
word is laid out as follows.

=======  ==========  ===================================================
Bits     Field       Meaning
=======  ==========  ===================================================
15:0     PT          Sum of the constituents' pT, saturated, 0.25 GeV
27:16    ETA         Seed's ETA field
38:28    PHI         Seed's PHI field
45:39    NCONST      Number of constituents
63:46                Zero
=======  ==========  ===================================================

5.3 Missing-energy words
------------------------

Beat 13 and beat 14 are laid out as follows.

=====  =======  ==========  ================================================
Beat   Bits     Field       Meaning
=====  =======  ==========  ================================================
13     15:0     PX          Sum of pT cos(phi), signed, saturated, 0.25 GeV
13     31:16    PY          Sum of pT sin(phi), signed, saturated, 0.25 GeV
13     63:32                Zero
14     15:0     MET         Magnitude of (-px, -py), saturated, 0.25 GeV
14     26:16    MET_PHI     Angle of (-px, -py), signed, pi/720, -720 to 719
14     31:27                Zero
14     47:32    SUMET       Sum of pT, saturated, 0.25 GeV
14     63:48                Zero
=====  =======  ==========  ================================================

6 Resets
========

Both resets are synchronous and active low. Their effects are given in the
table below.

===================  ===================================================
Reset                Effect
===================  ===================================================
aresetn alone        The first clock edge that samples aresetn low clears
                     every datapath pipeline and output register, so
                     m_jet tvalid is low from the next cycle. The inputs
                     are ignored and the block is unaligned until the next
                     orbit-start header on s_pf0 after aresetn rises.
                     Staging registers, banks, epoch, sticky bits and
                     counters keep their values. EVENT, ORBIT and the
                     alignment state restart.
presetn alone        The staging registers and CTRL take their defaults
                     and status is cleared. pready is low while presetn is
                     low. The datapath keeps running on its banks.
Both together        As both above, and both banks take the defaults with
                     epoch 0.
===================  ===================================================

At power-up both resets must be low together on at least one clock edge,
because only then do the banks and the epoch take their defaults.

An APB access or an input header on the first cycle after either reset
ends is handled normally. A software resync acts as aresetn on the datapath
for one cycle.

7 Registers
===========

The register file sits on the APB4 slave and is clocked by clk. It holds
the staging copy of the configuration, the commit and command bits and the
status of the block. The configuration that the datapath uses lives in two
banks behind the staging copy and is not visible on APB. The layout is
also delivered as a C header (sw/tq_jetmet_regs.h), generated from the same
table as this section by scripts/gen_regs.py. Every counter resets to zero.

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
Write of CONE_R above 127                          Set
Write of ORBIT_LEN below 4                         Set
Any other access                                   Clear
=================================================  ==========================

The limits on CONE_R and ORBIT_LEN apply to the field value after the byte
strobes are applied.

7.2 Register map
----------------

The registers are listed in the table below. The access types are RO, RW,
ST (staging copy of a configuration item) and W1C (write one to clear).
Bits not listed read as zero and are ignored on writes.

===========  ==========  ======  ==========  ================================================
Offset       Register    Access  Reset       Description
===========  ==========  ======  ==========  ================================================
0x000        ID          RO      0x54514A4D  Block identification
0x004        LATENCY     RO      0x00000096  Input header to output header, cycles
0x008        CTRL        RW      0x00000000  Commit and commands
0x010        STATE       RO      0x00000000  Frame state
0x014        EVENT       RO      0x00000000  Newest event number
0x018        ORBIT       RO      0x00000000  Orbit number of the newest event
0x01C        ERR         W1C     0x00000000  Sticky status bits
0x020        VERSION     RO      0x00000100  Release
0x100        SEED_THR    ST      0x00000014  Seed threshold
0x104        CONE_R      ST      0x0000005C  Cone radius
0x108        JET_THR     ST      0x0000003C  Jet threshold
0x10C        ETA_MAX     ST      0x00000226  Largest contributing eta magnitude
0x110        ORBIT_LEN   ST      0x00000252  Orbit length in events
0x200-0x220  COUNT[i]    W1C                 Status counter i, write 1 to bit 0 to clear
===========  ==========  ======  ==========  ================================================

The fields of the registers are given in the table below.

==========  =====  =========  ===================================================
Register    Bits   Field      Meaning
==========  =====  =========  ===================================================
ID          31:0   ID         ASCII TQJM
LATENCY     31:0   L          Latency L_J
CTRL        0      COMMIT     Staging copy pending, cleared by the snapshot
CTRL        1      RESYNC     Write 1 to clear the datapath and re-align, reads 0
CTRL        2      CLEAR      Write 1 to clear every counter and ERR bit, reads 0
STATE       0      EPOCH      Epoch of the newest event
STATE       1      ALIGNED    Block aligned
EVENT       31:0   EVENT      Event number, 0 at the aligning event
ORBIT       31:0   ORBIT      Orbit starts since the aligning event
ERR         8:0    ERR[i]     Counter i has counted
VERSION     15:8   MAJOR      1
VERSION     7:0    MINOR      0
SEED_THR    13:0   SEED_THR   0.25 GeV
CONE_R      7:0    R          pi/720, at most 127
JET_THR     15:0   JET_THR    0.25 GeV
ETA_MAX     11:0   ETA_MAX    pi/720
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
banks and the epoch stay as they are. ORBIT_LEN is read from the bank of
the current epoch, so a new orbit length applies from the orbit that takes
the snapshot.

The bank of the current epoch is never written. Because an orbit has at
least 4 events and L_J is less than four frames, the bank replaced by a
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
0      0x200   ALIGN_PF0   Events with an alignment error on s_pf0      2
1      0x204   ALIGN_PF1   Events with an alignment error on s_pf1      2
2      0x208   ALIGN_PF2   Events with an alignment error on s_pf2      2
3      0x20C   PROTO_PF0   Protocol errors on s_pf0                     Cycle of the beat + 2
4      0x210   PROTO_PF1   Protocol errors on s_pf1                     Cycle of the beat + 2
5      0x214   PROTO_PF2   Protocol errors on s_pf2                     Cycle of the beat + 2
6      0x218   JET_TRUNC   Events with JET_TRUNC                        L_J
7      0x21C   JET_SAT     Events with JET_SAT                          L_J
8      0x220   MET_SAT     Events with MET_SAT                          L_J
=====  ======  ==========  ===========================================  ==========================

An increment that reaches its counter on cycle c is seen by a read whose
access phase starts on cycle c + 1 or later. An increment that reaches a
counter on a cycle with presetn low is lost, and so is one still in the
datapath when aresetn or a resync clears it. An increment that reaches its
counter on the first cycle of aresetn or of a resync is counted. EVENT,
ORBIT and STATE show the newest event, its epoch included, from its cycle 1
on.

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
presetn alone       Staging copy, CTRL, counters and ERR take their reset
                    values. pready stays low while presetn is low, and an
                    access held in its access phase restarts when presetn
                    rises. It completes on the second cycle with presetn
                    high, a read returns the value after the reset and a
                    write takes effect after it. Banks and epoch are kept.
aresetn alone       STATE.ALIGNED, EVENT and ORBIT are cleared and the block
                    is unaligned. Staging copy, CTRL, banks, epoch and
                    status are kept, and APB accesses complete normally.
Both together       As both above, and both banks take the reset values of
                    the ST registers with epoch 0.
==================  ========================================================

A snapshot that is due on the first cycle of presetn is still taken,
because COMMIT clears at the end of that cycle. No snapshot is taken while
aresetn is low or a resync holds the datapath, so COMMIT stays set for the
next alignment. A write of CTRL.RESYNC holds the datapath in reset for the
cycle after the write completes. The block then aligns again on the next
orbit-start header on s_pf0.
