tq_link.v
