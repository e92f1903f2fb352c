tq_ctrl_count.v
tq_ctrl_cfg.v
tq_ctrl_strobe.v
tq_pv_ctrl_status.v
tq_pv_ctrl_regs.v
tq_pv_ctrl_frame.v
tq_pv_ctrl.v
