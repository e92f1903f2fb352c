tq_pv_peak_sum.v
tq_pv_peak_max.v
tq_pv_peak_fetch.v
tq_pv_peak_div.v
tq_pv_peak.v
