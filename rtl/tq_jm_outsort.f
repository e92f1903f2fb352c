tq_jm_outsort_rank.v
tq_jm_outsort.v
