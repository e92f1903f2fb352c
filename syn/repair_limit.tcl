# =============================================================================
# repair_limit.tcl : port delays on the built tree, hold repair without cap
# =============================================================================
# Sourced before the clock tree and before global routing. Each timing
# repair after the tree first refers the port delays to the tree's measured
# mean insertion delay at each corner, so that the constraints written by
# every later step carry them. The flow also stops hold repair at 20 % of the
# instance count, and that cap is lifted here.
source [file join [file dirname [info script]] port_delays.tcl]

# The extracted tree after detailed routing is faster than its estimate at
# global routing, by up to 30 ps in the layouts run, while the output ports
# keep the edge measured before routing. Hold repair therefore sees every
# output port 30 ps tighter than sign-off does, and the rule's own delays are
# set again before the step writes its constraints.
set ::tq_output_hold_guard 30

if { [llength [info procs tq_flow_repair_timing_helper]] == 0 } {
  rename repair_timing_helper tq_flow_repair_timing_helper
}
proc repair_timing_helper { args } {
  lassign [tq_tree_edges "Port delays referred to the clock tree"] early late
  puts [format "Port edges: %.1f ps for the input minimum and output maximum,\
    %.1f ps for the input maximum and output minimum" $early $late]
  tq_port_delays $early $late $::tq_output_hold_guard
  tq_flow_repair_timing_helper {*}$args -max_buffer_percent 100
  tq_port_delays $early $late
}
