tq_regbuf.v
