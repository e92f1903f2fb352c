tq_outsort.v
