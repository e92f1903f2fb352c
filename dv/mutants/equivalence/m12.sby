# =============================================================================
# m12.sby : reset value of the routed counts never reaches an output
# =============================================================================
# Mutant m12 changes only the reset value of routed_em_reg in tq_ingress.
# The harness proves, with every input free, that lane_eof_reg is never high
# while a routed count still holds a value loaded by reset. lane_eof_reg
# gates the only read of the counts, so any reset value gives the same
# outputs, and the mutant is equivalent to the product.
#
# abc pdr, so the prove result is unbounded. The port decoders and lane
# sorters are cut out, so their outputs are free on every cycle; that only
# adds behaviour. The cover task reaches an event end after a reset.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 56

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL --blackboxed-module tq_ingress_port --blackboxed-module tq_lane_sort tq_ingress_port.v tq_lane_sort.v tq_ingress.v m12_fv.sv --top m12_fv
hierarchy -top m12_fv
cutpoint -blackbox
prep -top m12_fv
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/tq_defs.vh
../../../rtl/tq_ingress_port.v
../../../rtl/tq_lane_sort.v
../../../rtl/tq_ingress.v
m12_fv.sv
