# =============================================================================
# rank.sby : jet ranking core proof at 4 jets with 2-bit and 16-bit keys
# =============================================================================
# k-induction, so the result is unbounded.  The depth below is the induction
# length, longer than the 2-cycle start-to-done latency.

[tasks]
prove_small prove
prove_wide prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
prove_small: read_slang --std 1800-2017 -DFORMAL tq_jm_outsort_rank.v tq_jm_outsort_rank_fv.sv --top tq_jm_outsort_rank_fv
prove_wide: read_slang --std 1800-2017 -DFORMAL tq_jm_outsort_rank.v tq_jm_outsort_rank_fv.sv --top tq_jm_outsort_rank_fv -G KEY_W=16
cover: read_slang --std 1800-2017 -DFORMAL tq_jm_outsort_rank.v tq_jm_outsort_rank_fv.sv --top tq_jm_outsort_rank_fv
prep -top tq_jm_outsort_rank_fv

[files]
../../../rtl/tq_jm_outsort_rank.v
tq_jm_outsort_rank_fv.sv
