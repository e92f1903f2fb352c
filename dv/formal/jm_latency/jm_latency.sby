# =============================================================================
# jm_latency.sby : tq_jetmet scheduler fixed latency
# =============================================================================
# k-induction, so the prove result is unbounded.  The depth below is the
# induction length.  The window checks reach 149 cycles past a header cycle,
# and the lemmas in the harness make them inductive within that length.
#
# The cover task stops at depth 12 and reaches only the start of a window,
# because a window that reaches its output stage needs more than 150 steps.
#
# No width is reduced, because tq_jm_ctrl has no size option.  Out-of-range
# selects give x bits, which are made free on every cycle, and that only adds
# behaviour.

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
read_slang --std 1800-2017 -DFORMAL tq_ctrl_count.v tq_ctrl_cfg.v tq_ctrl_strobe.v tq_jm_ctrl_status.v tq_jm_ctrl_regs.v tq_jm_ctrl_frame.v tq_jm_ctrl_sched.v tq_jm_ctrl_event.v tq_jm_ctrl.v tq_jm_ctrl_latency_fv.sv --top tq_jm_ctrl_latency_fv
prep -top tq_jm_ctrl_latency_fv
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/tq_defs.vh
../../../rtl/tq_jm_defs.vh
../../../rtl/tq_ctrl_count.v
../../../rtl/tq_ctrl_cfg.v
../../../rtl/tq_ctrl_strobe.v
../../../rtl/tq_jm_ctrl_status.v
../../../rtl/tq_jm_ctrl_regs.v
../../../rtl/tq_jm_ctrl_frame.v
../../../rtl/tq_jm_ctrl_sched.v
../../../rtl/tq_jm_ctrl_event.v
../../../rtl/tq_jm_ctrl.v
tq_jm_ctrl_latency_fv.sv
