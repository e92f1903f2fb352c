tq_ctrl_count.v
tq_ctrl_status.v
tq_ctrl_strobe.v
tq_ctrl_frame.v
tq_ctrl_hdr.v
tq_ctrl_cfg.v
tq_ctrl_regs.v
tq_ctrl.v
