# =============================================================================
# jm_cone.sby : cone engine claims and iteration schedule, 6 slots, 3 jets
# =============================================================================
# k-induction, so the prove result is unbounded.  The depth below is the
# induction length, longer than the 26 cycles from a load to the probe.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 30
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL tq_jm_cone_max.v tq_jm_cone_sum.v tq_jm_cone_engine.v tq_jm_cone_fv.sv --top tq_jm_cone_fv
prep -top tq_jm_cone_fv

[files]
../../../rtl/tq_jm_defs.vh
../../../rtl/tq_jm_cone_max.v
../../../rtl/tq_jm_cone_sum.v
../../../rtl/tq_jm_cone_engine.v
tq_jm_cone_fv.sv
