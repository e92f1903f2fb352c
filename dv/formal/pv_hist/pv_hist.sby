# =============================================================================
# pv_hist.sby : histogram copy keeps every increment, 4 bins
# =============================================================================
# k-induction, so the prove result is unbounded.  The depth below is the
# induction length.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL -DTQV_BIN_SHIFT=8 tq_pv_hist.v tq_pv_hist_fv.sv --top tq_pv_hist_fv
prep -top tq_pv_hist_fv

[files]
../../../rtl/tq_pv_defs.vh
../../../rtl/tq_pv_hist.v
tq_pv_hist_fv.sv
