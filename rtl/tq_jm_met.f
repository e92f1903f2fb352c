tq_jm_met_lane.v
tq_jm_met_cordic.v
tq_jm_met.v
