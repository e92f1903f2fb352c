# =============================================================================
# port_delays.tcl : port budgets referred to the clock tree
# =============================================================================
# Every port of a block or unit faces a flip-flop of a neighbour on the same
# clock tree, so a port's launch or capture edge is that neighbour's clock
# pin, one insertion delay after the ideal edge. Before the tree is built
# the latency is zero. Afterwards the flow calls tq_port_delays with the
# insertion delay of the design's own tree, the mean clock arrival of its
# registers as measured by tq_tree_latency, and the budgets are kept beyond
# that edge.

# -----------------------------------------------------------------------------
# Budgets beyond the neighbour's clock edge
# -----------------------------------------------------------------------------
set ::tq_port_max 625
set ::tq_port_min 50

proc tq_data_inputs {} {
  return [delete_from_list [all_inputs] [get_ports clk]]
}

proc tq_port_delays { latency {output_hold_guard 0} } {
  set inputs  [tq_data_inputs]
  set outputs [all_outputs]

  # launch one insertion delay after the ideal edge
  set_input_delay  -clock clk -max [expr {$::tq_port_max + $latency}] $inputs
  set_input_delay  -clock clk -min [expr {$::tq_port_min + $latency}] $inputs

  # capture one insertion delay after the ideal edge
  set_output_delay -clock clk -max [expr {$::tq_port_max - $latency}] $outputs
  set_output_delay -clock clk -min [expr {$::tq_port_min - $latency - $output_hold_guard}] $outputs
}

# -----------------------------------------------------------------------------
# Insertion delay of the built tree
# -----------------------------------------------------------------------------
# Returns the mean rising clock arrival over the register clock pins, with
# the earliest and latest arrival seen, in ps.
proc tq_tree_latency {} {
  set pins [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock==1"]
  set total 0.0
  set count 0
  set earliest ""
  set latest ""
  foreach pin $pins {
    set early [get_property $pin arrival_min_rise]
    set late  [get_property $pin arrival_max_rise]
    if { $early eq "" || $late eq "" } {
      continue
    }
    set total [expr {$total + ($early + $late) / 2.0}]
    incr count
    if { $earliest eq "" || $early < $earliest } {
      set earliest $early
    }
    if { $latest eq "" || $late > $latest } {
      set latest $late
    }
  }
  if { $count == 0 } {
    error "tq_tree_latency: no register clock pin has a clock arrival"
  }
  return [list [expr {$total / $count}] $earliest $latest]
}
