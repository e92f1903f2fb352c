+incdir+.
-F tq_jm_ctrl.f
-F tq_jm_ingress.f
-F tq_jm_cone.f
-F tq_jm_met.f
-F tq_jm_outsort.f
tq_jetmet.v
