tq_ctrl.v
