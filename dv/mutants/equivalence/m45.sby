# =============================================================================
# m45.sby : missing-energy result loaded before every os_rank
# =============================================================================
# Mutant m45 changes only the reset value of result_reg in tq_jm_met. The
# harness drives tq_jm_met from tq_jm_ctrl as in tq_jetmet, with every other
# input free, and proves that no os_rank comes while result_reg still holds
# a value loaded by a datapath reset. met_result is read only by
# tq_jm_outsort on os_rank, so the mutant is equivalent to the product inside
# tq_jetmet. Driven alone, tq_jm_met shows the reset value until its first
# result, a value that its interface leaves undefined.
#
# abc pdr, so the prove result is unbounded. Out-of-range selects give x
# bits, which are made free on every cycle; that only adds behaviour. The
# cover task reaches an os_rank after a reset.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 150

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL tq_ctrl_count.v tq_ctrl_cfg.v tq_ctrl_strobe.v tq_jm_ctrl_status.v tq_jm_ctrl_regs.v tq_jm_ctrl_frame.v tq_jm_ctrl_sched.v tq_jm_ctrl_event.v tq_jm_ctrl.v tq_jm_met_lane.v tq_jm_met_cordic.v tq_jm_met.v m45_fv.sv --top m45_fv
prep -top m45_fv
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/tq_defs.vh
../../../rtl/tq_jm_defs.vh
../../../rtl/tq_jm_trig_rom.vh
../../../rtl/tq_ctrl_count.v
../../../rtl/tq_ctrl_cfg.v
../../../rtl/tq_ctrl_strobe.v
../../../rtl/tq_jm_ctrl_status.v
../../../rtl/tq_jm_ctrl_regs.v
../../../rtl/tq_jm_ctrl_frame.v
../../../rtl/tq_jm_ctrl_sched.v
../../../rtl/tq_jm_ctrl_event.v
../../../rtl/tq_jm_ctrl.v
../../../rtl/tq_jm_met_lane.v
../../../rtl/tq_jm_met_cordic.v
../../../rtl/tq_jm_met.v
m45_fv.sv
