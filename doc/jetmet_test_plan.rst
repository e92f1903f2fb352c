.. ============================================================================
.. jetmet_test_plan.rst : tq_jetmet features and corner cases mapped to tests
.. ============================================================================

=====================
tq_jetmet test plan
=====================

1 Verification
==============

tq_jetmet is verified against its transaction-level model (dv/model/jmmodel).
The model takes one 48-cycle frame slot at a time, with the APB accesses and
resets that fall in it, and predicts every m_jet beat, every APB completion
and every status counter to the cycle. It computes the jets and the missing
energy bit-accurately, and gives the missing-energy magnitude and angle also
in double precision. The model has its own tests in
dv/model/test_jetmet_model.py.

The top-level benches tb_jetmet and tb_jm_config share one build of
tq_jetmet, with tq_jetmet_chk, every unit checker and tq_jetmet_cover bound
in. tb_jm_reduced runs four tb_jetmet tests on the reduced build (section 8),
and tb_chain runs tq_pfc followed by tq_jetmet, with tq_pvfind ahead of them
(tq_pvfind test plan, section "Chained test"). The tests of these four
benches are called top-level tests below. In each of them every m_jet
beat is compared with the model on every cycle, every aligned event must give
exactly one frame whose header leaves L_J cycles after its input header, and
every APB access is checked for its completion cycle, pslverr and read data.
Tests are named as ``bench.test``. Each directed case of the model package
(dv/model/jmmodel/cases.py) runs as one test of tb_jetmet named after the
case, and asserts the outcomes that the case states, first on the model's
prediction and then on the design.

tb_chain.test_pfc_jetmet sends ten pile-up events and one full event through
tq_pfc and on into tq_jetmet. tq_pfc's vertex link is driven by the
testbench and tq_pvfind is held in reset. The tq_pfc model feeds the
tq_jetmet model, both blocks are compared with their models, and every event
must reach m_jet exactly the sum of the two latencies after its tq_pfc input
header. The other tests of tb_chain compare m_jet in the same way behind
tq_pvfind and tq_pfc.

The unit benches tb_jm_ingress, tb_jm_cone, tb_jm_met, tb_jm_outsort and
tb_jm_ctrl check each unit against a reference of their own, with the unit's
checker bound where it has one. tb_ctrl_count checks the shared status
counter at tq_jetmet's one-bit increment.

Cover points are named ``cover property`` statements in tq_jetmet_cover,
bound into tq_jetmet. They are listed with the features in sections 4 and 6,
and every one of them must be hit by the top-level tests.

make test runs the model tests and the unit benches, and make formal runs
the proofs of section 7. The top-level benches are started by their own
scripts (dv/top_jm/tb_jetmet.py, tb_jm_reduced.py and dv/top_pv/tb_chain.py).
make test and make coverage do not run them yet, so make coverage neither
counts their lines nor reads the cover points of tq_jetmet_cover. Rows m35
to m48 of the mutant table lie in tq_jetmet units, and make mutants does not
run them until their testbench is filled in.

2 Targets
=========

The targets are measured by the following tests.

==  ============================================  ==============================================================
No  Target                                        Tests
==  ============================================  ==============================================================
1   Every output header leaves exactly L_J = 150  every top-level test, tb_jetmet.test_empty,
    cycles after its input header, for every      tb_jetmet.test_full, tb_jetmet.test_back_to_back,
    event                                         tq_jm_ctrl_chk a_*_after_hdr, a_*_only,
                                                  tq_jm_outsort_chk a_header_latency, jm_latency.sby
2   One event every 48 cycles, shown with 20      tb_jetmet.test_back_to_back,
    full events back to back                      tb_jetmet.test_case/name=full_back_to_back,
                                                  tb_jm_cone.back_to_back_full, tq_jetmet_chk a_header_period,
                                                  tq_jm_ctrl_chk a_hdr_period
3   Jet, missing-energy and header words          every top-level test, tb_jetmet.test_physics,
    bit-match the bit-accurate model              tb_chain.test_pfc_jetmet
4   On every event whose double-precision         tb_jetmet.test_met_accuracy, tb_jm_met.accuracy,
    magnitude is at least 40 LSB (10 GeV), MET    test_jetmet_model.test_met_accuracy
    is within 1 % of that magnitude plus 1 LSB,
    and MET_PHI within 2 LSB of the
    double-precision angle
==  ============================================  ==============================================================

tb_jetmet.test_met_accuracy runs 48 pile-up events and needs at least 20 of
them above the 40 LSB floor. tb_jm_met.accuracy runs 700 events on tq_jm_met
alone, against a reference of its own, and needs at least 300.

3 Invariants
============

The invariants of the design specification are held by the checks below.

========================================  ====================================================================
Invariant                                 Checks and tests
========================================  ====================================================================
The output header leaves exactly L_J      every top-level test, tq_jm_ctrl_chk a_rank_after_hdr,
cycles after the input header             a_take_after_hdr, tq_jm_outsort_chk a_header_latency, jm_latency.sby
Every aligned event gives exactly one     every top-level test, tq_jetmet_chk a_header_period, a_align_first,
output frame, one every 48 cycles         a_event_step, tq_jm_outsort_chk a_rank_period, a_header_period,
                                          tq_jm_ctrl_chk a_hdr_next_event
No slot is a member of two jets, and      tq_jm_cone_engine_chk a_claim_once, a_claim_contributes,
every member contributes                  a_claim_cone, jm_cone.sby, tb_jetmet.test_physics,
                                          tb_jetmet.test_full, tb_jetmet.test_back_to_back
Output jets are in pT non-increasing      tq_jm_outsort_chk a_pt_order, rank.sby, frame.sby,
order                                     tb_jm_outsort.ties_and_thresholds, tb_jetmet.test_physics
========================================  ====================================================================

4 Features
==========

Normal operation is covered by the features below.

=================================  =================================================  ======================
Feature                            Tests                                              Cover points
=================================  =================================================  ======================
Input frames and contribution      tb_jm_ingress.clean_frames,                        c_input_full
                                   tb_jm_ingress.eta_edges, tb_jetmet.test_full,
                                   tb_jetmet.test_frame_edges
Seeded cones and jet truncation    tb_jm_cone.random_events,                          c_twelve_jets,
                                   tb_jm_cone.random_items,                           c_jet_trunc,
                                   tb_jm_cone.all_slots_filled,                       c_count_jet_trunc
                                   tb_jm_cone.more_seeds_than_jets,
                                   tb_jetmet.test_physics, tb_jetmet.test_seeds
Jet ranking, JET_THR and output    tb_jm_outsort.back_to_back,                        c_no_jet,
frame                              tb_jm_outsort.ties_and_thresholds,                 c_equal_jet_pt
                                   tb_jetmet.test_empty
Missing energy                     tb_jm_met.quadrant_boundaries,                     c_met_zero_sum,
                                   tb_jm_met.table_sweep, tb_jm_met.zero_vector,      c_met_phi_low
                                   tb_jm_met.single_candidate,
                                   tb_jm_met.random_events,
                                   tb_jetmet.test_met_accuracy
Saturation flags                   tb_jm_cone.saturation, tb_jm_met.full_scale,       c_jet_sat, c_met_sat,
                                   tb_jm_ctrl.test_output_flags_counted,              c_jet_pt_full_scale,
                                   tb_jetmet.test_case/name=jet_saturation,           c_sumet_full_scale,
                                   tb_jetmet.test_case/name=px_saturation,            c_count_jet_sat,
                                   tb_jetmet.test_case/name=sumet_saturation          c_count_met_sat
Alignment, counters and schedule   tb_jm_ctrl.test_alignment_rules,
                                   tb_jm_ctrl.test_orbit_counters,
                                   tb_jm_ctrl.test_schedule_offsets,
                                   tb_jetmet.test_empty
Staged configuration and epochs    tb_jm_config.test_config_in_flight,                c_staging_write,
                                   tb_jm_config.test_snapshot_same_cycle,             c_commit, c_epoch_flip
                                   tb_jm_ctrl.test_snapshot_on_orbit_start,
                                   tb_jm_ctrl.test_snapshot_orbit_len,
                                   tb_jm_ctrl.test_snapshot_same_cycle,
                                   tb_jm_ctrl.test_rewrite_without_commit,
                                   tb_jm_cone.epoch_switch
Register map and bus timing        tb_jm_config.test_register_map,                    c_partial_strobe
                                   tb_jm_ctrl.test_register_map,
                                   tb_jm_ctrl.test_apb_timing
Status counters and sticky bits    tb_jm_config.test_counter_rules,                   c_clear
                                   tb_jm_ctrl.test_counter_same_cycle,
                                   tb_ctrl_count.saturation_single_steps,
                                   tb_ctrl_count.random_with_resets
Random traffic, faults and resets  tb_jm_config.test_random_traffic/seed=3,
                                   tb_jm_config.test_random_traffic/seed=11,
                                   tb_jm_ctrl.test_random_traffic
Behind tq_pfc                      every tb_chain test
=================================  =================================================  ======================

5 Directed cases
================

The directed cases of the model package are listed below, with the unit
tests that cover the same ground. overlap has no directed unit test.

================================================  ==============================================  ========================================
Test                                              Case                                            Unit tests
================================================  ==============================================  ========================================
tb_jetmet.test_case/name=phi_wrap                 A cone across the phi wrap                      tb_jm_cone.phi_wrap
tb_jetmet.test_case/name=equal_seeds              Seeds of equal pT, the lower index seeding and  tb_jm_cone.equal_pt_seeds,
                                                  ranking first                                   tb_jm_outsort.ties_and_thresholds
tb_jetmet.test_case/name=cone_edge                Candidates exactly on the cone edge and one     tb_jm_cone.cone_edge,
                                                  step outside                                    tb_jm_cone.largest_radius_edge
tb_jetmet.test_case/name=seed_threshold           Seeds at and below SEED_THR, jets at and below  tb_jm_cone.seed_threshold_edge,
                                                  JET_THR                                         tb_jm_outsort.ties_and_thresholds
tb_jetmet.test_case/name=overlap                  Overlapping cones, the shared candidate going
                                                  to the first jet
tb_jetmet.test_case/name=thirteenth_seed          A 13th seed sets JET_TRUNC and its counter      tb_jm_cone.more_seeds_than_jets
tb_jetmet.test_case/name=zero_thresholds          SEED_THR and JET_THR at 0 with one              tb_jm_cone.zero_threshold_one_candidate,
                                                  contributing candidate, beside a candidate of   tb_jm_ingress.eta_edges
                                                  weight 0 and one beyond ETA_MAX
tb_jetmet.test_case/name=jet_saturation           Five full-scale constituents in one cone set    tb_jm_cone.saturation
                                                  JET_SAT and MET_SAT
tb_jetmet.test_case/name=full_back_to_back        Full frames back to back, each with 12 jets     tb_jm_cone.back_to_back_full
                                                  and a 13th seed
tb_jetmet.test_case/name=px_saturation            px beyond 16 bits, then px, MET and sumET       tb_jm_met.full_scale
                                                  saturated together
tb_jetmet.test_case/name=sumet_saturation         sumET beyond 16 bits with a vector that         tb_jm_met.full_scale,
                                                  cancels exactly                                 tb_jm_met.zero_vector
tb_jetmet.test_case/name=zero_met                 Back-to-back candidates give MET 0 at angle 0   tb_jm_met.zero_vector
tb_jetmet.test_case/name=header_missing_orbit     The s_pf0 header missing at an orbit start and  tb_jm_ctrl.test_header_checks
                                                  on the event after it
tb_jetmet.test_case/name=aligning_pf1_missing     The s_pf1 header missing on the aligning        tb_jm_ctrl.test_header_checks
                                                  event, with the BX wrapping after it
tb_jetmet.test_case/name=silent_source            The source silent for five events               tb_jm_ctrl.test_silent_source
tb_jetmet.test_case/name=commit_orbit_flag        A commit two events after an orbit start and    tb_jm_ctrl.test_snapshot_on_orbit_start
                                                  an input ORBIT bit on the next header, which
                                                  takes no snapshot
tb_jetmet.test_case/name=unequal_headers          Header words that differ across the streams     tb_jm_ctrl.test_header_checks
tb_jetmet.test_case/name=tlast_moved              tlast on beat 45 instead of 46                  tb_jm_ingress.frame_errors
tb_jetmet.test_case/name=tvalid_low               tvalid low on a candidate beat                  tb_jm_ingress.frame_errors
tb_jetmet.test_case/name=frame_faults             A header with tlast, tvalid on an idle beat,    tb_jm_ingress.frame_errors
                                                  and tuser in mid-frame
tb_jetmet.test_case/name=datapath_reset           aresetn in an output frame, then an aligning    tb_jm_ctrl.test_aresetn_alone
                                                  header
tb_jetmet.test_case/name=register_reset_snapshot  presetn on the snapshot cycle with COMMIT       tb_jm_ctrl.test_snapshot_on_presetn
                                                  pending
================================================  ==============================================  ========================================

6 Errors and resets
===================

Error inputs and resets are covered by the tests below.
tb_jetmet.test_aresetn_mid_event, test_presetn_mid_event and
test_both_mid_event each place an input header and an APB access on the
first cycle after their reset ends.

=================================  =================================================  ========================
Case                               Tests                                              Cover points
=================================  =================================================  ========================
Protocol errors on a stream        tb_jetmet.test_case/name=tlast_moved,              c_tlast_out_of_place,
                                   tb_jetmet.test_case/name=tvalid_low,               c_candidate_tvalid_low,
                                   tb_jetmet.test_case/name=frame_faults,             c_hdr_proto_err,
                                   tb_jetmet.test_frame_edges,                        c_count_proto_pf0,
                                   tb_jm_ingress.frame_errors,                        c_count_proto_pf1,
                                   tb_jm_ctrl.test_proto_flag_window                  c_count_proto_pf2
Header checks and passed-on        tb_jetmet.test_case/name=header_missing_orbit,     c_header_missing,
header bits                        tb_jetmet.test_case/name=aligning_pf1_missing,     c_headers_differ,
                                   tb_jetmet.test_case/name=unequal_headers,          c_hdr_align_err,
                                   tb_jetmet.test_case/name=silent_source,            c_hdr_passed_flags,
                                   tb_jm_ctrl.test_header_checks,                     c_count_align_pf0,
                                   tb_jm_ctrl.test_silent_source                      c_count_align_pf1,
                                                                                      c_count_align_pf2
Inputs while unaligned             tb_jm_ingress.unaligned_ignored,
                                   tb_jm_ctrl.test_alignment_rules,
                                   tb_jetmet.test_resync
Refused APB accesses               tb_jm_config.test_refused_writes,                  c_refused_write,
                                   tb_jm_config.test_register_map,                    c_refused_read
                                   tb_jm_ctrl.test_refusals
aresetn alone in mid-traffic       tb_jetmet.test_aresetn_mid_event,                  c_aresetn_in_traffic,
                                   tb_jetmet.test_case/name=datapath_reset,           c_apb_after_aresetn,
                                   tb_jm_ctrl.test_aresetn_alone,                     c_header_after_aresetn
                                   tb_jm_ctrl.test_aresetn_on_header_cycle
presetn alone in mid-traffic       tb_jetmet.test_presetn_mid_event,                  c_presetn_in_traffic,
                                   tb_jetmet.test_case/name=register_reset_snapshot,  c_access_held,
                                   tb_jm_ctrl.test_presetn_alone,                     c_apb_after_presetn,
                                   tb_jm_ctrl.test_snapshot_on_presetn                c_header_after_presetn
Both resets together               tb_jetmet.test_both_mid_event,                     c_both_in_traffic
                                   tb_jm_ctrl.test_both_resets
Resync through CTRL                tb_jetmet.test_resync,                             c_resync, c_realign
                                   tb_jetmet.test_realign_off_grid,
                                   tb_jm_ctrl.test_resync
Reset in traffic in every unit     tb_jm_ingress.reset_mid_frame,
                                   tb_jm_cone.reset_mid_event,
                                   tb_jm_met.reset_mid_event,
                                   tb_jm_outsort.reset_in_flight,
                                   tb_ctrl_count.random_with_resets
=================================  =================================================  ========================

7 Proofs
========

make formal runs the SymbiYosys harnesses below. Their properties are also
checked in every simulation by the bound checkers tq_jm_ctrl_chk,
tq_jm_cone_engine_chk, tq_jm_outsort_rank_chk and tq_jm_outsort_chk.

==============  ==================================================================  ================================
Harness         Property                                                            Engine and depth
==============  ==================================================================  ================================
jm_latency.sby  Every tq_jm_ctrl strobe of an event (missing-energy start, engine   k-induction, depth 4, unbounded
                load, ranking and status take) comes at its fixed cycle after the
                header with the event's tag and engine, and nothing comes in its
                place otherwise. The output stage receives the event's number,
                epoch, BX and orbit flag, and the next header follows exactly one
                frame later. Full size
jm_cone.sby     One cone engine at 6 slots and 3 jets. No slot is claimed by two    k-induction, depth 30, unbounded
                jets, the claimed mask is the union of the jets, a claim takes
                only open contributing slots, a load gives exactly NJET iterations
                7 cycles apart, and each seed is the open slot of highest pT and
                lowest index
rank.sby        The jet ranking core at 4 jets, with 2-bit and with 16-bit keys,    k-induction, depth 6, unbounded
                has a fixed latency, gives every rank to exactly one jet and
                orders the jets as the design specification ranks them
frame.sby       The tq_jm_outsort output frame at 3 jets shows every jet exactly    k-induction, depth 24, unbounded
                once, on the beat of its rank, with null words on the other jet
                beats and the header and tlast on their beats
==============  ==================================================================  ================================

8 Reduced-size run
==================

tb_jm_reduced builds tq_jetmet with the ranks per region and the jet count
of the reduced build in the layout configuration (syn/tq_jetmet/config.mk),
runs the model at the same sizes, and runs the tb_jetmet tests below. Every
output beat is compared with the model as in the full-size run.

============================  ========================================================================
Test                          Stimulus
============================  ========================================================================
tb_jetmet.test_physics        tq_pfc's generator and model feed the block
tb_jetmet.test_full           Every slot holds a contributing candidate, and sumET counts only the
                              ranks that the build reads
tb_jetmet.test_seeds          More seeds than jets, with the hardest candidate on the first rank that
                              the build ignores
tb_jetmet.test_back_to_back   20 full events back to back
============================  ========================================================================

The unit benches also build their unit at reduced sizes: tb_jm_cone at 6
ranks and 4 jets, tb_jm_ingress at 6 and at 4 ranks, and tb_jm_outsort at 4
and at 3 jets.

9 Gate level
============

``make gates BLOCK=tq_jetmet`` synthesizes the whole block at the layout
sizes and simulates the netlist in Icarus on the ASAP7 cell models. It runs
outside CI. Each test starts from X in its own simulation, and every output
beat is compared with the model at the layout sizes.

================================  ====================================================================
Test                              Check
================================  ====================================================================
tb_jm_gates.test_reset_from_x     m_jet tvalid, tlast and tuser, pready and pslverr known from the
                                  cycle after reset, an ID read on the first cycle, then two events
tb_jm_gates.test_events           Generator, full, 13-seed and pile-up events with status reads,
                                  latency 150 on every frame
================================  ====================================================================
