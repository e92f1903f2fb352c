.. ============================================================================
.. pvfind_test_plan.rst : tq_pvfind features and corner cases mapped to tests
.. ============================================================================

=====================
tq_pvfind test plan
=====================

1 Verification
==============

tq_pvfind is verified against its reference model (dv/model/pvmodel), which
is written from the interface and design specifications. find_vertex is the
bit-accurate peak search of one event, and z0_double gives the vertex of the
same window in double precision. PvModel runs the three track links, both
resets and the APB writes of a whole test cycle by cycle, and predicts every
m_vtx cycle, every register read and every status counter. Its framing
decisions are those of the tq_pfc model, which it calls. The model has its
own tests in dv/model/test_pvfind_model.py.

Three benches run the top-level tests. pv_top (dv/top_pv/tb_pvfind.py) and
pv_config (dv/top_pv/tb_pv_config.py) use the full-size build, and
pv_reduced (dv/top_pv/tb_pv_reduced.py) runs six tb_pvfind tests on the
layout build of 32 bins of 32 z0 LSB, with the model at the same bin shift.
Every dv/sva/tq_pv*.sv checker is bound in, and the simulation starts from a
random initial state (+verilator+rand+reset+2). In every test:

* m_vtx (tvalid, tdata, tlast) is compared with the model on every cycle,
  so a missing, extra, late or wrong word fails;
* every word is matched to its event by BX and order, and its latency is
  measured and must equal L_V and the LATENCY register;
* every APB access is checked for its setup and completion cycles, pslverr
  and read data, and pready must stay low while presetn is low.

Tests are named ``bench.test`` below. The link drivers place tracks on
random cycles within 1 to 47 unless a test fixes the cycles, and several
tests drive random tdata, tuser and tlast on cycles with tvalid low.

2 Targets
=========

The targets of the block are measured by the tests below.

==  ===========================================  ==============================================
No  Target                                       Tests
==  ===========================================  ==============================================
1   Every vertex word leaves exactly L_V cycles  every top-level test (63 at full size, 64 in
    after its input header                       pv_reduced)
2   One event every 48 cycles with all three     tb_pvfind.test_back_to_back, also in
    links at 47 tracks, none dropped             pv_reduced
3   Z0 and SUM bit-match the bit-accurate model  every top-level test
4   The bit-accurate Z0 equals the double-       test_pvfind_model.test_z0_matches_double
    precision vertex rounded with halves up
==  ===========================================  ==============================================

tb_pvfind.test_physics and test_back_to_back print the share of generator
events whose word lies within 20 LSB of the true primary vertex, and the
number of events without a word. No target is set on that share.

3 Features
==========

Normal operation is covered by the features below.

===================================  ==================================================
Feature                              Tests
===================================  ==================================================
Pile-up events, random gaps          tb_pvfind.test_physics
Full occupancy back to back          tb_pvfind.test_back_to_back
Same-bin merge of one cycle          tb_pvfind.test_same_bin
Peak search, window sums, tie-break  tb_pvfind.test_bin_edges,
                                     test_pvfind_model.test_tie_lower_bin
Track selection and weight cap       tb_pvfind.test_cuts, test_pvfind_model.test_selection
Window width W                       tb_pv_config.test_window_limits
Register map, strobes, pprot         tb_pv_config.test_register_map
Staged configuration and epochs      tb_pv_config.test_commit_in_flight,
                                     tb_pv_config.test_window_limits
Counters, BX stepping, ORBIT_LEN     tb_pv_config.test_orbit_len
Status counters and ERR              tb_pv_config.test_counters, every status read
Register and counter timing          tb_pv_config.test_register_timing
Random traffic, faults and resets    tb_pv_config.test_random_traffic/seed=3,
                                     tb_pv_config.test_random_traffic/seed=11,
                                     tb_pv_config.test_random_traffic/seed=29
===================================  ==================================================

tb_pv_config.test_register_timing reads EVENT, STATE, CTRL and the counters
on the cycle before and the cycle on which each change is specified to be
seen. tb_pv_config.test_random_traffic draws frames with framing faults and
silent links, staging writes inside and outside the limits, commits,
counter and ERR clears, reads of every register, and aresetn, presetn and
resync in mid-frame. Datapath resets are kept off cycle 1 of a frame there,
because the specification does not state whether a snapshot due on a cycle
with aresetn low is taken.

4 Corner cases
==============

The corner cases and the tests that cover them are listed below.

================================================  ==========================================
Case                                              Test
================================================  ==========================================
Three tracks of one cycle in one bin              tb_pvfind.test_same_bin
All weight in bin 0 and in the last bin           tb_pvfind.test_bin_edges,
                                                  test_pvfind_model.test_edges
Peak window at the top edge                       tb_pvfind.test_bin_edges
Two equal windows, the lower bin winning          tb_pvfind.test_bin_edges
W of 1 and of 4, writes of 0, 5 and 8 refused     tb_pv_config.test_window_limits
ORBIT_LEN below 4 and REF_PORT of 3 refused       tb_pv_config.test_window_limits
Empty event, no word and NO_VTX counted           tb_pvfind.test_empty
pT at PT_MIN and just below                       tb_pvfind.test_cuts
pT above PT_MAX, weight capped                    tb_pvfind.test_cuts
\|eta\| at ETA_MAX and just above, ETA of -2048   tb_pvfind.test_cuts
PEAK_MIN above the peak and at it                 tb_pvfind.test_peak_min
SUM saturated at 65535                            tb_pvfind.test_sum_saturation
s_trk1 header missing with tracks following       tb_pvfind.test_framing_faults
Header with a wrong BX, and a wrong ORBIT bit     tb_pvfind.test_framing_faults
tlast missing, a track after tlast, a header      tb_pvfind.test_framing_faults
in mid-frame
REF_PORT 2 with s_trk0 silent                     tb_pv_config.test_ref_port
REF_PORT 1 with s_trk0 silent                     tb_pv_config.test_ref_port_1
Commit with events in flight, staging write       tb_pv_config.test_commit_in_flight
refused mid-orbit, cancel, staging write and
COMMIT on the snapshot cycle
ORBIT_LEN of 4, a new length from the next        tb_pv_config.test_orbit_len
orbit, BX wrap at 4096
Resync mid-event, headers without ORBIT           tb_pv_config.test_resync
ignored, realignment
aresetn on the word's cycle (word sent)           tb_pv_config.test_areset_on_word
aresetn on the cycle before the word (no word)    tb_pv_config.test_areset_before_word
Header and APB access on the first cycle after    tb_pv_config.test_areset_on_word,
aresetn                                           tb_pv_config.test_areset_before_word
aresetn alone mid-event under traffic             tb_pv_config.test_areset_mid_event
presetn alone mid-event, access and header on     tb_pv_config.test_preset_mid_event
the first cycle after it
A read held in its access phase by presetn        tb_pv_config.test_preset_mid_event
Reads during aresetn                              tb_pv_config.test_areset_on_word,
                                                  tb_pv_config.test_areset_before_word
Both resets together, banks to defaults, access   tb_pv_config.test_both_resets
and aligning header on the first cycle after
Read and clear meeting an increment, W1C,         tb_pv_config.test_counters
CTRL.CLEAR
Unmapped offsets, RO writes, paddr[1:0] and       tb_pv_config.test_register_map
byte strobes
================================================  ==========================================

5 Chained test
==============

tb_chain runs tq_pvfind, tq_pfc and tq_jetmet on the same track links, with
tq_pfc's streams driving tq_jetmet (dv/top_pv/tq_chain.v). The vertex link
of tq_pfc is selected by the harness inputs vtx_sel and vtx_stages, which
each test sets before reset. With vtx_sel low, m_vtx drives the vertex link
through a chain of nine register stages, tapped after the number of stages
given by vtx_stages. Every test uses four stages unless its row says
otherwise, and the models place the word on tq_pfc's vertex link after the
same number of stages. Every output of the three blocks is then compared on
every cycle with the three models in series, and every APB read with the
model of its block. The testbench also records each word on tq_pfc's vertex
link and the cycle after the input header of its BX on which it arrives. With
vtx_sel high, the testbench drives the vertex link itself, and tq_pvfind is
held in reset with m_vtx tvalid and pready checked low on every cycle. The
tests are listed below.

===================================  ==========================================  ==========================================
Feature                              Test                                        Checks
===================================  ==========================================  ==========================================
Vertex word used by its own event    tb_chain.test_chain_events                  12 events with primary vertices more
                                                                                 than 60 LSB apart and one full event.
                                                                                 Each tq_pfc header has VTX_MISS clear and
                                                                                 the Z0 of its own event's word, and the
                                                                                 stimulus is checked to change every
                                                                                 event's candidates when a word is
                                                                                 applied to the next event
Latency through the chain            tb_chain.test_chain_events,                 L_V of 63 with the word on tq_pfc's
                                     tb_chain.test_pfc_reset_alone,              cycle 67, L of 133 and L_J of 150
                                     tb_chain.test_vertex_efficiency
Vertex word on the last cycle of     tb_chain.test_vertex_last_cycle             Nine stages and the checks of
tq_pfc's window                                                                  test_chain_events on 12 other spaced
                                                                                 events. Every word is seen on tq_pfc's
                                                                                 vertex link on cycle 72 after its input
                                                                                 header, and each tq_pfc header has
                                                                                 VTX_MISS clear and its own event's Z0
tq_pfc reset alone and realigned     tb_chain.test_pfc_reset_alone               tq_pfc aresetn alone mid-orbit, an ID
                                                                                 read on the first cycle after it,
                                                                                 realignment on the next orbit start,
                                                                                 VTX_UNMATCHED up by exactly one
Vertex finding on generator events   tb_chain.test_vertex_efficiency             Share of 30 events within 20 LSB of the
                                                                                 true primary vertex, events without a
                                                                                 word, all outputs compared
tq_pfc and tq_jetmet on a vertex     tb_chain.test_pfc_jetmet                    Ten pile-up events and one full event,
link of the testbench                                                            tq_pfc against its model and tq_jetmet
                                                                                 against jmmodel fed by it, L + L_J from
                                                                                 tq_pfc's input header to m_jet
===================================  ==========================================  ==========================================

6 Model tests
=============

The model's own tests are listed below. They run under pytest with the
other model tests.

=========================================  ==============================================================
Test                                       Checks
=========================================  ==============================================================
test_latency                               L_V of 63 at full size and 64 at the layout size
test_worked_window                         One window worked by hand
test_z0_matches_double                     Z0 equals the double-precision vertex rounded with halves
                                           up on 3,200 random windows, W of 1 to 4, both sizes
test_halves_round_up                       A mean exactly halfway between two LSB rounds up
test_tie_lower_bin                         Equal single bins and equal windows
test_edges                                 Bins 0 and 255, 0 and 31, a window past the last bin
test_selection                             PT_MIN, PT_MAX, ETA_MAX and ETA of -2048
test_empty_and_peak_min                    No tracks, PEAK_MIN, weights of zero
test_sum_saturates                         SUM at 65535 and the word layout
test_model_words_and_bx                    Word cycles, BX stepping and wrap, a short orbit
test_model_framing                         Missing header, wrong BX and missing tlast, with their
                                           counter cycles
test_model_commit_and_refusals             WINDOW limits, the snapshot cycle, COMMIT and STATE
test_model_reset_word_cycle                aresetn on the word's cycle and on the cycle before
test_model_resync_and_ref_port             REF_PORT limit, resync and alignment on s_trk2
test_model_counter_clear_meets_increment   Clear meeting an increment, CTRL.CLEAR and ERR
test_generator                             Primary vertex share, link occupancy and truth
=========================================  ==============================================================
