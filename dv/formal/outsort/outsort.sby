# =============================================================================
# outsort.sby : ranking core proof at 5 candidates, 3 and 4 slots
# =============================================================================
# k-induction, so the result is unbounded.  The depth below is the induction
# length, longer than the 5-cycle start-to-done latency.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL tq_outsort_rank.v tq_outsort_rank_fv.sv --top tq_outsort_rank_fv
prep -top tq_outsort_rank_fv

[files]
../../../rtl/tq_defs.vh
../../../rtl/tq_outsort_rank.v
tq_outsort_rank_fv.sv
