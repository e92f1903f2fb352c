tq_ingress.v
