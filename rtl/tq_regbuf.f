tq_regbuf_list.v
tq_regbuf.v
