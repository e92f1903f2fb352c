# =============================================================================
# frame.sby : output frame of tq_jm_outsort at 3 jets
# =============================================================================
# Every jet that is shown appears exactly once, on the beat of its rank, and
# the other jet beats are null words.  k-induction, so the result is
# unbounded.  The depth is longer than the 21 cycles from os_rank to the
# last beat.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL -DTQJ_NJET=3 tq_jm_outsort_rank.v tq_jm_outsort.v tq_jm_outsort_frame_fv.sv --top tq_jm_outsort_frame_fv
prep -top tq_jm_outsort_frame_fv

[files]
../../../rtl/tq_jm_defs.vh
../../../rtl/tq_jm_outsort_rank.v
../../../rtl/tq_jm_outsort.v
tq_jm_outsort_frame_fv.sv
