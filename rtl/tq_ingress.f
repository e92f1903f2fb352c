tq_ingress_port.v
tq_lane_sort.v
tq_ingress.v
