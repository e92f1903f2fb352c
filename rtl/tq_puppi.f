tq_puppi.v
tq_puppi_msb.v
tq_puppi_pre.v
tq_puppi_pair.v
tq_puppi_acc.v
tq_puppi_fin.v
