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
