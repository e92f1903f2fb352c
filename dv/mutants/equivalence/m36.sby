# =============================================================================
# m36.sby : counter clear value at the status counter width
# =============================================================================
# Mutant m36 widens the zero padding of the clear value in tq_jm_ctrl_count
# from CNT_W - 1 to CNT_W + 1 bits. The harness proves, with every input
# free, that on every clear the product's count_next equals the mutant's
# concatenation cut to the CNT_W bits of count_next. The two designs differ
# in that assignment alone, so the mutant is equivalent to the product.
#
# abc pdr, so the prove result is unbounded. The cover task reaches a clear
# that meets an increment on a nonzero count.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 4

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL tq_jm_ctrl_count.v m36_fv.sv --top m36_fv
prep -top m36_fv

[files]
../../../rtl/tq_jm_defs.vh
../../../rtl/tq_jm_ctrl_count.v
m36_fv.sv
