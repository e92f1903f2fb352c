# =============================================================================
# latency.sby : tq_ctrl schedule and output header timing
# =============================================================================
# k-induction, so the prove result is unbounded.  The depth below is the
# induction length.  The window checks reach 156 cycles past an ing_hdr, and
# the lemmas in the harness make them inductive within that length.
#
# The cover task stops at depth 12 and reaches only the start of a window,
# because a window that reaches its output header needs more than 133 steps.
#
# No width is reduced.  Out-of-range selects in the register file give x
# bits, which are made free on every cycle; that only adds behaviour.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL tq_ctrl_count.v tq_ctrl_status.v tq_ctrl_strobe.v tq_ctrl_frame.v tq_ctrl_hdr.v tq_ctrl_cfg.v tq_ctrl_regs.v tq_ctrl.v tq_ctrl_latency_fv.sv --top tq_ctrl_latency_fv
prep -top tq_ctrl_latency_fv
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
tq_ctrl_latency_fv.sv
