# =============================================================================
# m34.eqy : mutant m34 of tq_outsort_rank against the product RTL
# =============================================================================
# The mutant widens the zero replication that pads the key vector. The
# assignment truncates it to the pad slice, keeping its low bits, which are
# zero at every width, so the two designs are equal whenever the pad exists.
# The pad is generated only when NPAD exceeds NCAND, which is not so at the
# full size (49 candidates in 7 steps of 7). The proof is therefore run at a
# small size that generates it: 5 candidates in 2 steps of 3, so NPAD is 6.
# make formal writes the mutant copy with
# `scripts/mutants.py apply m34 build/formal/mutants/m34`.

[gold]
read_slang -I../../../rtl ../../../rtl/tq_outsort_rank.v --top tq_outsort_rank -G NCAND=5 -G NSLOT=4 -G NLANE=2 -G NREF=3 -G KEY_W=4 -G DATA_W=3 -G META_W=2
prep -top tq_outsort_rank

[gate]
read_slang -I../../../rtl ../../../build/formal/mutants/m34/rtl/tq_outsort_rank.v --top tq_outsort_rank -G NCAND=5 -G NSLOT=4 -G NLANE=2 -G NREF=3 -G KEY_W=4 -G DATA_W=3 -G META_W=2
prep -top tq_outsort_rank

[strategy sat]
use sat
depth 5
