.. ============================================================================
.. test_plan.rst : features and corner cases mapped to tests
.. ============================================================================

=========================
tarqeq-pfc test plan
=========================

1 Verification
==============

tq_pfc is verified against the Python reference model in its bit-accurate
mode, and the PUPPI weights also against its double-precision mode. Every
top-level test runs with the bound checkers on, and tq_pfc_chk checks the
output frame, the unit strobe schedule and the configuration epoch of every
event. Tests are named as ``bench.test``. The top-level benches tb_top,
tb_config and tb_physics share one build of tq_pfc. SymbiYosys proves the
fixed latency and the tq_outsort ordering at small sizes (section 7). The
reduced build that is laid out is simulated at RTL and at gate level
(section 8).

Cover points are named ``cover property`` statements in tq_pfc_cover, bound
into tq_pfc. The coverage run reads their counts from the merged coverage
file and fails when one of them is never hit. Line and branch coverage of the
RTL must reach 90 % each.

2 Targets
=========

The targets are measured by the following tests.

==  =============================================  =============================================
No  Target                                         Tests
==  =============================================  =============================================
1   Constant latency, at most 192 cycles           tq_pfc_chk (a_sched_*, a_header_period),
                                                   tb_top.test_empty_events,
                                                   tb_top.test_full_occupancy,
                                                   tb_top.test_overflow,
                                                   tb_top.test_vertex_window, latency.sby
2   One event every 48 cycles at full occupancy    tb_top.test_full_occupancy,
                                                   tb_top.test_pileup_run
3   Candidates bit-match the bit-accurate model    every tb_top and tb_physics test,
                                                   tb_physics.test_candidate_types
4   PUPPI weight error against the float model     tb_physics.test_puppi_weight_error
==  =============================================  =============================================

3 Invariants
============

Each invariant is held by a bound assertion and by the scoreboard, as
listed below.

=============================================  ===============================================
Invariant                                      Checks and tests
=============================================  ===============================================
Latency is constant                            tq_pfc_chk a_header_period and a_sched_*,
                                               tq_ctrl_latency_chk, latency.sby,
                                               outsort_frame.sby
Each routed track is one charged candidate     tq_link_chk a_charged_per_track,
per region, or is counted as truncated         tq_outsort_rank_chk a_once_or_truncated,
                                               outsort.sby, tb_top.test_overflow
Neutral residuals are never negative           tq_link_chk a_neutral_record,
                                               tb_physics.test_link_track_above_calo
Output pT is non-increasing within a region    tq_outsort_rank_chk a_pt_order, outsort.sby,
                                               tb_outsort.ties_and_wrap
=============================================  ===============================================

4 Features
==========

Normal operation is covered by the features below.

=========================================  =============================================  ====================
Feature                                    Tests                                          Cover points
=========================================  =============================================  ====================
Object decode and region routing           tb_ingress.test_decode_edges,
                                           tb_top.test_region_edges
Region lists, sorting and truncation       tb_regbuf.test_random_occupancy,               c_drop_trk,
                                           tb_regbuf.test_overflow_full,                  c_drop_had,
                                           tb_ingress.test_drop_counts,                   c_drop_em,
                                           tb_top.test_overflow                           c_drop_mu,
                                                                                          c_hdr_in_trunc
Linking and candidate types                tb_link.directed,                              c_id_ch_had,
                                           tb_physics.test_candidate_types,               c_id_electron,
                                           tb_physics.test_photon_residual,               c_id_muon,
                                           tb_physics.test_electron_with_hadron,          c_id_ne_had,
                                           tb_physics.test_shared_muon_track              c_id_photon
PUPPI weights, central and forward         tb_puppi.random_full,
                                           tb_puppi_fin.central_and_forward,
                                           tb_physics.test_forward_boundary
Output ranking, truncation and frame       tb_outsort.back_to_back_events,                c_out_trunc,
                                           tb_top.test_full_occupancy,                    c_region_full,
                                           tb_top.test_empty_events                       c_frame_empty
Staged configuration and epochs            tb_config.test_every_item_between_orbits,      c_epoch_flip
                                           tb_config.test_pending_commit,
                                           tb_config.test_snapshot_cycle_writes,
                                           tb_ctrl.test_snapshot_epoch
Status counters and sticky errors          tb_config.test_counter_clear_meets_increment,
                                           tb_ctrl_count.saturation
Identification and release registers       tb_config.test_version,
                                           tb_ctrl.test_apb_registers
=========================================  =============================================  ====================

5 Corner cases
==============

The corner cases of the requirements are mapped as follows.

=========================================  =============================================  ====================
Case                                       Tests                                          Cover points
=========================================  =============================================  ====================
Object on a region edge, across phi wrap   tb_top.test_region_edges,
                                           tb_ingress.test_phi_wrap_bank1,
                                           tb_ingress.test_negative_centre_wrap,
                                           tb_physics.test_boundary_chains
Two clusters at equal delta-R              tb_physics.test_link_equal_distance,
                                           tb_top.test_link_corners
Track pT above nearby calorimeter energy   tb_physics.test_link_track_above_calo,
                                           tb_top.test_link_corners
Vertex on cycle 72                         tb_top.test_vertex_window,                     c_vtx_cycle_72
                                           tb_vtxassoc.arrival_cycles
Vertex never arrives                       tb_top.test_vertex_window,                     c_vtx_missing
                                           tb_vtxassoc.arrival_cycles
Late, unmatched and duplicate vertex       tb_top.test_vertex_neighbours,                 c_vtx_late,
words                                      tb_vtxassoc.random_words                       c_vtx_unmatched,
                                                                                          c_vtx_dup
APB LUT write mid-orbit                    tb_config.test_lut_write_mid_orbit,            c_lut_write_running
                                           tb_config.test_table_across_orbit_start
Reset mid-event, then re-alignment         tb_top.test_reset_realign,                     c_aresetn_in_frame,
                                           tb_config.test_areset_during_update,           c_realign
                                           tb_ctrl.test_aresetn_mid_event
=========================================  =============================================  ====================

6 Errors and resets
===================

Error inputs and resets are covered by the tests below.

=========================================  =============================================  ====================
Case                                       Tests                                          Cover points
=========================================  =============================================  ====================
Link protocol error                        tb_top.test_framing_errors,                    c_proto_err
                                           tb_ingress.test_framing_errors
Alignment error on a port                  tb_top.test_framing_errors,                    c_align_err
                                           tb_config.test_reference_port
Object outside the sector                  tb_top.test_region_edges                       c_out_of_sector
Resynchronization through CTRL             tb_ctrl.test_resync,                           c_resync
                                           tb_config.test_realign_keeps_committed
presetn alone, and both resets             tb_config.test_preset_mid_traffic,
                                           tb_config.test_access_after_each_reset,
                                           tb_ctrl.test_both_resets
Refused APB writes                         tb_config.test_refused_writes,
                                           tb_ctrl.test_refused_writes
Reset in traffic in every unit             tb_ingress.test_reset_in_traffic,
                                           tb_regbuf.test_reset_mid_event,
                                           tb_link.reset_in_flight,
                                           tb_vtxassoc.reset_mid_event,
                                           tb_puppi.reset_mid_traffic,
                                           tb_outsort.reset_mid_frame
=========================================  =============================================  ====================

7 Proofs
========

make formal runs every SymbiYosys harness under dv/formal and the
equivalence proofs of retired mutants under dv/mutants/equivalence, and
passes only when every task reports PASS. The harnesses of tq_pfc are listed
below. The tq_jetmet harnesses, which the same target runs, are listed in
the tq_jetmet test plan.

==================  ==============================================================  ================================
Harness             Property                                                        Engine and depth
==================  ==============================================================  ================================
latency.sby         Every tq_ctrl strobe and the output header of an event come at  k-induction, depth 4, unbounded
                    their fixed cycles after the event's header, with its tag, BX
                    and orbit flag, and nothing comes in their place otherwise.
                    The next header follows exactly one frame later
outsort_frame.sby   The tq_outsort output frame has its header, beats and tlast on  abc pdr, unbounded
                    their cycles for any region contents, with the ranking core
                    cut out
outsort.sby         The ranking core at 5 candidates over 3 and 4 slots has a       k-induction, depth 12, unbounded
                    fixed latency, places each candidate of rank below the slot
                    count exactly once in its own slot, counts the rest as
                    truncated, and packs the slots in pT non-increasing order
m12.sby             Mutant m12 is equivalent to the product, because the routed     abc pdr, unbounded
                    counts of tq_ingress are never read while they hold a value
                    loaded by reset
m23.sby             Mutant m23 is equivalent to the product inside tq_pfc, because  abc pdr, unbounded
                    with tq_ctrl driving tq_vtxassoc the table entry of every
                    vtx_rel is set
==================  ==============================================================  ================================

Mutant m34 is proved equivalent with eqy (m34.eqy, SAT on every partition
of tq_outsort_rank at its default sizes). make formal writes the mutant copy
of the RTL with ``scripts/mutants.py apply m34`` and runs the proof.

8 Layout capacities and gate level
==================================

8.1 RTL at the layout capacities
--------------------------------

tb_reduced builds tq_pfc with each set of layout capacities in the layout
configuration (syn/tq_pfc/config.mk), each in its own build, and runs the
model at the same capacities: the reduced set (4 tracks and charged slots, 2
hadronic and 2 EM clusters, 1 muon, 4 neutral slots per region) and the small
set of the tq_puppi layout (2, 1, 1, 1 and 2). Every test first checks that
the simulated lists have those capacities, compares every output beat with the model and measures the
latency of every event. make test runs the bench, and make coverage runs it
without coverage so that it stays out of the full-size figures. The tests
are listed below.

==============================  ==================================================================================
Test                            Stimulus and checks beyond the model comparison
==============================  ==================================================================================
tb_reduced.test_pileup          40 pile-up events with up to 3 jets and random gaps, at least one of them
                                overflowing a list in the model
tb_reduced.test_at_capacity     16 events that fill every region list exactly to its capacity, with no drop and
                                IN_TRUNC clear
tb_reduced.test_full_links      10 events with 47 objects on every link, every list full, IN_TRUNC set and every
                                drop counter of the model above zero
tb_reduced.test_overflow        An overflowing region in each of the six regions, each followed by a pile-up
                                event, with IN_TRUNC set
tb_reduced.test_dense_regions   Every output slot that a region can fill at these capacities, with pT ties and a
                                muon beyond the capacity
==============================  ==================================================================================

8.2 Gate level
--------------

make gates synthesizes the reduced build with the synthesis step of the
OpenROAD flow and simulates the netlist in Icarus on the ASAP7 cell models.
The run fails when the netlist is older than the RTL or was built with
other capacities. Each test runs in its own simulation, so both start from
X. The target runs outside CI. The tests are listed below.

===========================  =====================================================================================
Test                         Stimulus and checks
===========================  =====================================================================================
tb_gates.test_reset_from_x   Every register starts at X. After both resets, with an ID read set up on the first
                             cycle after them, every control output is known on every cycle of two events, and
                             the read returns the ID value
tb_gates.test_events         A pile-up, an at-capacity, an overflowing and a full event, compared beat by beat
                             with the model, with the latency of every event measured
===========================  =====================================================================================
