# =============================================================================
# m34.eqy : mutant m34 of tq_outsort_rank against the product RTL
# =============================================================================
# The mutant widens the zero replication that pads the key vector. The
# assignment truncates it to the pad slice, so the two designs should be
# equal at the instance sizes used in tq_outsort. make formal writes the
# mutant copy with `scripts/mutants.py apply m34 build/formal/mutants/m34`.

[gold]
read_slang -I../../../rtl ../../../rtl/tq_outsort_rank.v --top tq_outsort_rank
prep -top tq_outsort_rank

[gate]
read_slang -I../../../rtl ../../../build/formal/mutants/m34/rtl/tq_outsort_rank.v --top tq_outsort_rank
prep -top tq_outsort_rank

[strategy sat]
use sat
depth 5
