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
                 event's first region arrived, so the last    snapshot banks in tq_ctrl, each stage       tq_pfc_chk epoch assertion,
                 event of an orbit ran on two configurations  reads the bank of its own region's epoch    tb_ctrl.test_snapshot_epoch
2      Serious   One frozen vertex served a whole region      Two-entry frozen table by event parity,     tb_top.test_vertex_neighbours,
                 sweep, so region 5 of event N could take     z0 and flag carried in the region bundle    tb_vtxassoc.arrival_cycles,
                 N+1's z0 or missing flag                                                                 tq_pfc_chk vertex tag assertion
3      Serious   A multi-word table rewrite split by an       COMMIT bit, snapshot only at the first      tb_config.test_table_across_orbit_start,
                 orbit start                                  orbit start after COMMIT                    tb_ctrl.test_rewrite_without_commit
4      Serious   After aresetn or resync some units held the  Banks live in tq_ctrl and no unit keeps a   tb_config.test_areset_during_update,
                 new snapshot and others the old one          copy, the aligning event is an orbit start  tb_ctrl.test_aresetn_mid_event
5      Serious   Any track with an EM cluster in its cone     Electron only within the resolution band,   tb_physics.test_link_pion_beside_electron,
                 became an electron                           EM energy merged or left as a photon        tb_link.directed
6      Serious   A one-cone margin did not hold a chain of    Cone limits of the design specification,    tb_physics.test_boundary_chains,
                 links, so a track was subtracted twice       section "Cone limits", writes refused       tb_config.test_refused_writes
7      Minor     Orbits shorter than the pipeline re-used a   Minimum orbit length of 4 events            tb_config.test_refused_writes,
                 bank still in use                                                                        tb_ctrl.test_refused_writes
8      Minor     A vertex on cycle 72 counted both missing    Freeze on cycle 74, after a cycle-72 word   tb_top.test_vertex_window,
                 and late                                     is matched                                  tb_vtxassoc.arrival_cycles
9      Minor     Region windows added up to 49 beats          Region 5 has one idle beat                  tq_pfc_chk header period assertion,
                                                                                                          every tb_top test
10     Minor     Alignment only on s_trk0                     REF_PORT register                           tb_config.test_reference_port,
                                                                                                          tb_ctrl.test_ref_port
11     Minor     The read bank would be inferred as a memory  Registers with explicit selects            make elab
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
                 change after resync when the epoch bit       local copy and the banks hold through       tq_pfc_chk epoch assertion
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
