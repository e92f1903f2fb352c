tq_outsort_rank.v
tq_outsort.v
