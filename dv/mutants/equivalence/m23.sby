# =============================================================================
# m23.sby : vertex table entry set on every release
# =============================================================================
# Mutant m23 changes only the reset value of tab_valid_reg in tq_vtxassoc.
# The harness drives tq_vtxassoc from tq_ctrl as in tq_pfc, with every other
# input free, and proves that the table entry of every vtx_rel is set.
# tab_valid_reg is read only on vtx_rel, where both values agree, so the
# mutant is equivalent to the product inside tq_pfc. Driven alone with a
# release that no freeze preceded, tq_vtxassoc would show the difference,
# which the bound checker rejects as outside its protocol.
#
# abc pdr, so the prove result is unbounded. Out-of-range selects in the
# register file give x bits, which are made free on every cycle; that only
# adds behaviour. The cover task reaches a release after a reset.
#
# The size cannot be reduced, because the argument rests on the release
# and freeze times of tq_ctrl, which are fixed by the product. The first
# release after a reset is reached at step 80, so the cover is checked from
# step 76 on. Earlier steps are unrolled without a solver call, which took
# most of the run time. The trace is written as a witness file (.yw) only,
# because its VCD is slow to dump at this depth. A cover left unreached
# fails the run, as does a failed or undecided proof.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 84
cover: skip 76
cover: vcd off

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL tq_ctrl_count.v tq_ctrl_status.v tq_ctrl_strobe.v tq_ctrl_frame.v tq_ctrl_hdr.v tq_ctrl_cfg.v tq_ctrl_regs.v tq_ctrl.v tq_vtxassoc.v m23_fv.sv --top m23_fv
prep -top m23_fv
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/tq_defs.vh
../../../rtl/tq_cdf_defaults.vh
../../../rtl/tq_ctrl_count.v
../../../rtl/tq_ctrl_status.v
../../../rtl/tq_ctrl_strobe.v
../../../rtl/tq_ctrl_frame.v
../../../rtl/tq_ctrl_hdr.v
../../../rtl/tq_ctrl_cfg.v
../../../rtl/tq_ctrl_regs.v
../../../rtl/tq_ctrl.v
../../../rtl/tq_vtxassoc.v
m23_fv.sv
