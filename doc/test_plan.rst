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
fixed latency and the tq_outsort ordering at small sizes.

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
per region, or is counted as truncated         tq_outsort_chk a_once_or_truncated,
                                               outsort.sby, tb_top.test_overflow
Neutral residuals are never negative           tq_link_chk a_neutral_record,
                                               tb_physics.test_link_track_above_calo
Output pT is non-increasing within a region    tq_outsort_chk a_pt_order, outsort.sby,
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
                                           tb_ctrl.test_snapshot_epoch
Status counters and sticky errors          tb_config.test_counter_clear_meets_increment,
                                           tb_ctrl_count.saturation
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
