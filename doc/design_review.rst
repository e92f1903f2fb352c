.. ============================================================================
.. design_review.rst : review findings and their coverage
.. ============================================================================

==========================
tarqeq-pfc design review
==========================

1 Findings
==========

The plan was reviewed before design work by reviewers who worked concrete
cases through it. Each row gives the failing case, its severity, the fix and
the test or run that covers it. Tests are cocotb tests, named as
``bench.test``. The top-level benches are tb_top, tb_config and tb_physics,
and tq_pfc_chk is the top-level bound checker.

=====  ========  ===========================================  ==========================================  ==========================================
No.    Severity  Failing case                                 Fix                                         Covered by
=====  ========  ===========================================  ==========================================  ==========================================
1      Serious   Units switched configuration when an         One-bit epoch in every event tag, two       tb_config.test_every_item_between_orbits,
                 event's first region arrived, so the last    snapshot banks in tq_ctrl, each stage       tq_pfc_chk a_epoch_* (every stage),
                 event of an orbit ran on two configurations  reads the bank of its own region's epoch    tb_ctrl.test_snapshot_epoch
2      Serious   One frozen vertex served a whole region      Two-entry frozen table by event parity,     tb_top.test_vertex_neighbours,
                 sweep, so region 5 of event N could take     z0 and flag carried in the region bundle    tb_vtxassoc.arrival_cycles,
                 N+1's z0 or missing flag                                                                 tq_pfc_chk a_vtx_tag
3      Serious   A multi-word table rewrite split by an       COMMIT bit, snapshot only at the first      tb_config.test_table_across_orbit_start,
                 orbit start                                  orbit start after COMMIT                    tb_ctrl.test_rewrite_without_commit
4      Serious   After aresetn or resync some units held the  Banks live in tq_ctrl and no unit keeps a   tb_config.test_areset_during_update,
                 new snapshot and others the old one          copy, the aligning event is an orbit start  tb_ctrl.test_aresetn_mid_event
5      Serious   Any track with an EM cluster in its cone     Electron only within the resolution band,   tb_physics.test_link_pion_beside_electron,
                 became an electron                           EM energy merged or left as a photon        tb_link.directed, tb_top.test_pileup_run
6      Serious   A one-cone margin did not hold a chain of    Cone limits of the design specification,    tb_physics.test_boundary_chains,
                 links, so a track was subtracted twice       section "Cone limits", writes refused       tb_config.test_refused_writes
7      Minor     Orbits shorter than the pipeline re-used a   Minimum orbit length of 4 events            tb_config.test_refused_writes,
                 bank still in use                                                                        tb_ctrl.test_refused_writes
8      Minor     A vertex on cycle 72 counted both missing    Freeze on cycle 74, after a cycle-72 word   tb_top.test_vertex_window,
                 and late                                     is matched                                  tb_vtxassoc.arrival_cycles
9      Minor     Region windows added up to 49 beats          Region 5 has one idle beat                  tq_pfc_chk a_header_period (every output
                                                                                                          stream), every tb_top test
10     Minor     Alignment only on s_trk0                     REF_PORT register                           tb_config.test_reference_port,
                                                                                                          tb_ctrl.test_ref_port
11     Minor     The read bank would be inferred as a memory  Registers with explicit selects             make elab
=====  ========  ===========================================  ==========================================  ==========================================

2 Second reading
================

The cases below came from a second reading of the plan and the
requirements. The table uses the same columns.

=====  ========  ===========================================  ==========================================  ==========================================
No.    Severity  Failing case                                 Fix                                         Covered by
=====  ========  ===========================================  ==========================================  ==========================================
S1     Serious   A photon with a soft track in its EM cone    An EM cluster whose first linked track has  tb_physics.test_photon_residual,
                 and no hadronic cluster was claimed by the   no hadronic cluster emits the residual      tb_link.directed
                 track and lost                               above EM_THR as a photon
S2     Serious   Electron tracks were subtracted from         Electrons are left out of the hadronic      tb_physics.test_electron_with_hadron,
                 hadronic energy they did not deposit         track sums                                  tb_link.directed
S3     Serious   Longer link chains than the cone limits      Limits R_had + 3 R_em and                   tb_physics.test_boundary_chains,
                 allowed, so an edge photon was lost          R_had + 2 R_em + 2 R_mu added               tb_config.test_refused_writes
S4     Serious   Alignment snapshotted a half-written         The aligning event snapshots only with      tb_config.test_realign_keeps_committed
                 staging copy                                 COMMIT set
S5     Minor     A stage keeping a local copy missed a        Not applicable, because no stage keeps a    tb_config.test_realign_keeps_committed,
                 change after resync when the epoch bit       local copy and the banks hold through       tq_pfc_chk a_epoch_*
                 matched                                      resync
S6     Serious   Staging writes while COMMIT was pending      Staging writes refused while COMMIT is      tb_config.test_pending_commit,
                 were taken with the pending update           set, clearing COMMIT cancels                tb_ctrl.test_refused_writes
=====  ========  ===========================================  ==========================================  ==========================================

3 Findings during verification
==============================

The cases below were found by the testbenches while the units were
integrated. Each was fixed in the design or settled in the specification.

=====  ========  ===========================================  ==========================================  ==========================================
No.    Severity  Failing case                                 Fix                                         Covered by
=====  ========  ===========================================  ==========================================  ==========================================
V1     Serious   The first event of a new epoch was routed    tq_ingress selects the centre from the      tb_config.test_every_item_between_orbits,
                 with the old sector phi centre, because the  frame's bank from cycle 2, after the        tb_ingress.test_phi_wrap_bank1
                 bank is written on the event's cycle 1       snapshot write
V2     Minor     Vertex words seen while unaligned were       The vertex link is ignored until the first  tb_top.test_reset_realign,
                 counted as unmatched                         slot opens after reset                      tb_vtxassoc.reset_mid_event
V3     Minor     A STATE read on the snapshot cycle showed    STATE shows the epoch of the newest event   tb_ctrl.test_state_on_snapshot_cycle
                 the new event number with the old epoch      on that cycle too
V4     Minor     The APB write decode ran from paddr to       The select and merged data are registered   make synth, tb_ctrl, tb_config
                 about 500 register enables in one cycle      on the first access cycle
V5     Minor     The output word conversion chained a mux,    An extra stage, phi base stored with the    make synth, tb_outsort
                 three adds and the wrap in one cycle         region, wrap candidates in parallel
=====  ========  ===========================================  ==========================================  ==========================================

4 tq_jetmet
===========

The tq_jetmet plan was reviewed in the same way before its design work,
against the requirements, the plan and the tarqeq-pfc interface
specification. The findings and their coverage are listed in the table
below. The top-level benches are tb_jetmet and tb_jm_config, and
tq_jetmet_chk is the top-level bound checker. Each directed case of the
model package runs as one test of tb_jetmet, named after the case
(``tb_jetmet.test_case/name=silent_source``). Every top-level test compares
each m_jet beat, output headers included, with the model.

=====  ========  ===========================================  ==========================================  ==============================================
No.    Severity  Failing case                                 Fix                                         Covered by
=====  ========  ===========================================  ==========================================  ==============================================
J1     Serious   A missing input header was filled in from    tq_jm_ctrl runs its own event, BX and       tb_jetmet.test_case/name=header_missing_orbit,
                 the previous event. After a resync of the    orbit counters on ORBIT_LEN, checks every   tb_jetmet.test_case/name=aligning_pf1_missing,
                 source the filled BX left the grid, the      header against them and builds the output   tb_jetmet.test_case/name=silent_source,
                 ORBIT bit was copied, and the aligning       header from them (tq_jetmet interface       tb_jm_ctrl.test_silent_source,
                 event had no previous event to copy from     specification, section "Alignment and       tb_jm_ctrl.test_header_checks,
                                                              counters")                                  tq_jetmet_chk a_align_first, a_event_step,
                                                                                                          a_bx_step
J2     Minor     A snapshot taken on an input ORBIT bit two   The snapshot follows the block's own orbit  tb_jetmet.test_case/name=commit_orbit_flag,
                 events after the previous one rewrote the    counter and never an input ORBIT bit, and   tb_jm_config.test_refused_writes,
                 bank of an event still in flight             ORBIT_LEN below 4 is refused (tq_jetmet     tb_jm_ctrl.test_snapshot_on_orbit_start,
                                                              interface specification, section            tq_jm_ctrl_chk a_bank0_held_in_flight,
                                                              "Configuration staging and commit")         a_bank1_held_in_flight, a_snapshot_on_hdr
J3     Minor     With an 8-cycle loop, event N+2 overwrote    A 7-cycle loop, and each engine holds its   tb_jetmet.test_case/name=full_back_to_back,
                 an engine's bank copy while the last jet's   copy from cycle 49 to its last read on      tb_jetmet.test_back_to_back,
                 pT sum and the truncation check still read   cycle 144 (tq_jetmet design specification,  tb_jm_cone.back_to_back_full,
                 it                                           section "Schedule")                         tq_jm_cone_chk a_copy_not_reloaded,
                                                                                                          a_rank_after_load,
                                                                                                          tq_jm_cone_engine_chk a_copy_held, jm_cone.sby
J4     Minor     With SEED_THR at 0, a claimed or empty slot  Every key carries a valid bit, only open    tb_jetmet.test_case/name=zero_thresholds,
                 won the maximum tree with key 0 and made a   slots compete, and an iteration without an  tb_jm_cone.zero_threshold_one_candidate,
                 jet of pT 0 at candidate 0's position        open slot gives no jet (tq_jetmet design    tq_jm_cone_engine_chk a_seed_is_max,
                                                              specification, section "Seeded cones")      jm_cone.sby
J5     Minor     A saturated jet pT had no flag of its own    JET_SAT header bit and status counter       tb_jetmet.test_case/name=jet_saturation,
                 in the output                                (tq_jetmet interface specification,         tb_jm_cone.saturation,
                                                              sections "Header word" and "Status")        tq_jm_outsort_chk a_stat_jet_sat
=====  ========  ===========================================  ==========================================  ==============================================

5 tq_pvfind
===========

The tq_pvfind plan was reviewed in the same way before its design work, by
a reviewer who read the requirements, the plan and tq_pfc's interface
specification. The benches are tb_pvfind, tb_pv_config, tb_pv_reduced and
tb_chain, and tq_pvfind_chk is the top-level bound checker. The findings
and their coverage are listed below.

=====  ========  ===========================================  ==========================================  ==============================================
No.    Severity  Failing case                                 Fix                                         Covered by
=====  ========  ===========================================  ==========================================  ==============================================
P1     Serious   The word took its BX from the counters,      The BX is latched on each event's cycle 1   tq_pvfind_chk a_word_bx and a_start_tag,
                 which step to event N+1 on cycle 48 of N,    and travels in the event tag to the word    tq_pv_peak_chk (word BX equal to the start
                 so N's word filled tq_pfc's slot for N+1     (tq_pvfind design specification, section    tag's), tb_chain.test_chain_events
                 and every event used the previous vertex     "Configuration epoch")
P2     Minor     A missing cycle-0 beat was both a protocol   A missing or malformed cycle-0 beat is a    tb_pvfind.test_framing_faults,
                 error dropping the link and an alignment     protocol error and drops the link, an       test_pvfind_model.test_model_framing,
                 error whose tracks were still used           alignment error is only a BX or ORBIT       tb_pv_ingress.framing_faults
                                                              mismatch
P3     Minor     Three compare levels of the maximum tree     Two levels a cycle, four cycles for 256     make synth BLOCK=tq_pvfind, slack of u_peak
                 per cycle took about 3.45 ns                 sums
P4     Minor     A z0 clamp that could never fire, with       No clamp, floor(4N / S) by four restoring   tb_pvfind.test_bin_edges,
                 unreachable branches                         steps, z0 equal to the double-precision     test_pvfind_model.test_z0_matches_double,
                                                              value                                       tb_pv_peak.edge_bins,
                                                                                                          tb_pv_peak.random_windows
P5     Minor     With s_trk0 down tq_pvfind never aligned     REF_PORT register                           tb_pv_config.test_ref_port,
                                                                                                          tb_pv_config.test_ref_port_1
P6     Minor     After tq_pfc realigns, the word of the       Stated for chained use, one VTX_UNMATCHED   tb_chain.test_pfc_reset_alone
                 event before its aligning event finds no     after each tq_pfc alignment (tq_pvfind
                 open slot                                    interface specification, section "Chained
                                                              use")
P7     Minor     A word loaded on the cycle before aresetn    m_vtx tvalid low from the cycle after the   tb_pv_config.test_areset_on_word,
                 is presented on the first reset cycle        first reset cycle, the word on that cycle   tb_pv_config.test_areset_before_word,
                                                              is sent and correct                         tq_pvfind_chk a_reset_quiet
P8     Minor     The size was underestimated and each large   Whole-block layout at 32 bins of 32 z0      make pnr BLOCK=tq_pvfind, tb_pv_reduced,
                 unit alone is over 40,000 cells              LSB                                         make gates BLOCK=tq_pvfind
=====  ========  ===========================================  ==========================================  ==============================================
