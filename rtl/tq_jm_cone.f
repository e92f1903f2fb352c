tq_jm_cone_max.v
tq_jm_cone_sum.v
tq_jm_cone_engine.v
tq_jm_cone.v
