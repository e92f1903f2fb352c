tq_pv_ingress_link.v
tq_pv_ingress.v
