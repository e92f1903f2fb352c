[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 160

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -DFORMAL -I. tq_ctrl_count.v tq_ctrl_status.v tq_ctrl_strobe.v tq_ctrl_frame.v tq_ctrl_hdr.v tq_ctrl_cfg.v tq_ctrl_regs.v tq_ctrl.v tq_ctrl_latency_fv.sv --top tq_ctrl_latency_fv
prep -top tq_ctrl_latency_fv
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/tq_defs.vh
../../../rtl/tq_tables.vh
../../../rtl/tq_ctrl_count.v
../../../rtl/tq_ctrl_status.v
../../../rtl/tq_ctrl_strobe.v
../../../rtl/tq_ctrl_frame.v
../../../rtl/tq_ctrl_hdr.v
../../../rtl/tq_ctrl_cfg.v
../../../rtl/tq_ctrl_regs.v
../../../rtl/tq_ctrl.v
tq_ctrl_latency_fv.sv
