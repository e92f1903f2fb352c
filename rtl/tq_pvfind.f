+incdir+.
-F tq_pv_ctrl.f
-F tq_pv_ingress.f
-F tq_pv_hist.f
-F tq_pv_peak.f
tq_pvfind.v
