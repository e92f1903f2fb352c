tq_jm_ingress_port.v
tq_jm_ingress.v
