.. ============================================================================
.. design_review.rst : review findings and their coverage
.. ============================================================================

==========================
tarqeq-pfc design review
==========================

1 Findings
==========

The plan was reviewed before design work by reviewers who worked concrete
cases through it. A second reading of the plan added the cases in section
2. Each row gives the failing case, its severity, the fix and the test or
run that covers it. Test names are cocotb tests in the named bench.

=====  ========  ===========================================  ==========================================  ==========================================
No.    Severity  Failing case                                 Fix                                         Covered by
=====  ========  ===========================================  ==========================================  ==========================================
1      Serious   Units switched configuration when an         One-bit epoch in every event tag, two       tq_pfc_chk epoch assertion;
                 event's first region arrived, so the last    snapshot banks, each stage reads the bank   tb_ctrl snapshot tests
                 event of an orbit ran on two configurations  of its own region's epoch
2      Serious   One frozen vertex served a whole region      Two-entry frozen table by event parity,     tb_vtxassoc, tb_top vertex tests,
                 sweep, so region 5 of event N could take     z0 and flag carried in the region bundle    tq_pfc_chk vertex tag assertion
                 N+1's z0 or missing flag
3      Serious   A multi-word table rewrite split by an       COMMIT bit, snapshot only at the first      tb_ctrl
                 orbit start                                  orbit start after COMMIT
4      Serious   After aresetn or resync some units held the  Banks live in tq_ctrl, no unit keeps a      tb_ctrl re-alignment tests
                 new snapshot and others the old one          copy, the aligning event is an orbit start
5      Serious   Any track with an EM cluster in its cone     Electron only within the resolution band,   tb_link directed cases
                 became an electron                           EM energy merged or left as a photon
6      Serious   A one-cone margin did not hold a chain of    Cone limits of the design specification,    tb_ctrl refused writes
                 links, so a track was subtracted twice       section "Cone limits", writes refused
7      Minor     Orbits shorter than the pipeline re-used a   Minimum orbit length of 4 events            tb_ctrl refused write
                 bank still in use
8      Minor     A vertex on cycle 72 counted both missing    Freeze on cycle 74, after a cycle-72 word   tb_vtxassoc, tb_top vertex tests
                 and late                                     is matched
9      Minor     Region windows added up to 49 beats          Region 5 has one idle beat                  tq_pfc_chk header period assertion
10     Minor     Alignment only on s_trk0                     REF_PORT register                           tb_ctrl alignment on another port
11     Minor     The read bank would be inferred as a memory  Registers with explicit selects            make elab
=====  ========  ===========================================  ==========================================  ==========================================

2 Second reading
================

The cases below came from a second reading of the plan and the
requirements. The table uses the same columns.

=====  ========  ===========================================  ==========================================  ==========================================
No.    Severity  Failing case                                 Fix                                         Covered by
=====  ========  ===========================================  ==========================================  ==========================================
S1     Serious   A photon with a soft track in its EM cone    An EM cluster whose first linked track has  tb_link photon with a soft track
                 and no hadronic cluster was claimed by the   no hadronic cluster emits the residual
                 track and lost                               above EM_THR as a photon
S2     Serious   Electron tracks were subtracted from         Electrons are left out of the hadronic      tb_link electron beside a neutral hadron
                 hadronic energy they did not deposit         track sums
S3     Serious   Longer link chains than the cone limits      Limits R_had + 3 R_em and                   tb_ctrl refused writes
                 allowed, so an edge photon was lost          R_had + 2 R_em + 2 R_mu added
S4     Serious   Alignment snapshotted a half-written         The aligning event snapshots only with      tb_ctrl alignment without COMMIT
                 staging copy                                 COMMIT set
S5     Minor     A stage keeping a local copy missed a        Not applicable, because no stage keeps a    tq_pfc_chk epoch assertion
                 change after resync when the epoch bit       local copy and the banks hold through
                 matched                                      resync
S6     Serious   Staging writes while COMMIT was pending      Staging writes refused while COMMIT is      tb_ctrl staging write while COMMIT
                 were taken with the pending update           set, clearing COMMIT cancels
=====  ========  ===========================================  ==========================================  ==========================================
