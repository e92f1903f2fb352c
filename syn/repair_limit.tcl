# =============================================================================
# repair_limit.tcl : port delays on the built tree, hold repair without cap
# =============================================================================
# Sourced before the clock tree and before global routing. Each timing
# repair after the tree first refers the port delays to the register clock
# pin nearest the tree's mean insertion delay, so that the constraints
# written by every later step carry them. The flow also stops hold repair
# at 20 % of the instance count, and that cap is lifted here.
source [file join [file dirname [info script]] port_delays.tcl]

if { [llength [info procs tq_flow_repair_timing_helper]] == 0 } {
  rename repair_timing_helper tq_flow_repair_timing_helper
}
proc repair_timing_helper { args } {
  tq_port_delays [tq_tree_reference "Port delays referred to the clock tree"]
  tq_flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
