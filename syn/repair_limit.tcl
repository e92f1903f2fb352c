# =============================================================================
# repair_limit.tcl : hold repair without the flow's buffer cap
# =============================================================================
# A unit laid out alone sees its inputs 50 ps after the ideal clock edge,
# while its own flip-flops are clocked after the tree's insertion delay, so
# hold repair has to pad most input bits. The flow stops repair at 20 % of
# the instance count. The cap is lifted here, and the input delays stay as
# the SDC gives them.
rename repair_timing_helper tq_flow_repair_timing_helper
proc repair_timing_helper { args } {
  tq_flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
