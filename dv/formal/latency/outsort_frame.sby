# =============================================================================
# outsort_frame.sby : output frame timing with the ranking core cut out
# =============================================================================
# abc pdr, so the prove result is unbounded.  The ranking core is a black
# box whose outputs are free on every cycle, so the frame holds for any
# region contents.  The cover task reaches the last beat of a frame.
#
# Out-of-range selects give x bits, which are made free on every cycle; that
# only adds behaviour.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 52

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL --blackboxed-module tq_outsort_rank tq_outsort_rank.v tq_outsort.v tq_outsort_frame_fv.sv --top tq_outsort_frame_fv
hierarchy -top tq_outsort_frame_fv
cutpoint -blackbox
prep -top tq_outsort_frame_fv
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/tq_defs.vh
../../../rtl/tq_outsort_rank.v
../../../rtl/tq_outsort.v
tq_outsort_frame_fv.sv
