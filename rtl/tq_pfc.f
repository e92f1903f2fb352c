+incdir+.
-F tq_ctrl.f
-F tq_ingress.f
-F tq_regbuf.f
-F tq_link.f
-F tq_vtxassoc.f
-F tq_puppi.f
-F tq_outsort.f
tq_pfc.v
