tq_pv_hist.v
