tq_ctrl_count.v
tq_ctrl_cfg.v
tq_ctrl_strobe.v
tq_jm_ctrl_status.v
tq_jm_ctrl_regs.v
tq_jm_ctrl_frame.v
tq_jm_ctrl_sched.v
tq_jm_ctrl_event.v
tq_jm_ctrl.v
