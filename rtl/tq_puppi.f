tq_puppi.v
