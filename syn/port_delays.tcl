# =============================================================================
# port_delays.tcl : port budgets referred to the clock tree
# =============================================================================
# Every port of a block or unit faces a flip-flop of a neighbour on the same
# clock tree, so a port's launch or capture edge is that neighbour's clock
# pin, one insertion delay after the ideal edge. Before the tree is built
# both latencies are zero. Afterwards the flow calls tq_port_delays with the
# smallest and largest clock arrival of the design's own registers, measured
# on its tree by tq_tree_latency, and each bound takes the end of that range
# that is harder for it, so the tree's skew is charged to the port.

# -----------------------------------------------------------------------------
# Budgets beyond the neighbour's clock edge
# -----------------------------------------------------------------------------
set ::tq_port_max 625
set ::tq_port_min 50

proc tq_data_inputs {} {
  return [delete_from_list [all_inputs] [get_ports clk]]
}

proc tq_port_delays { latency_min latency_max } {
  set inputs  [tq_data_inputs]
  set outputs [all_outputs]

  # early launch for hold, late launch for setup
  set_input_delay  -clock clk -max [expr {$::tq_port_max + $latency_max}] $inputs
  set_input_delay  -clock clk -min [expr {$::tq_port_min + $latency_min}] $inputs

  # early capture for setup, late capture for hold
  set_output_delay -clock clk -max [expr {$::tq_port_max - $latency_min}] $outputs
  set_output_delay -clock clk -min [expr {$::tq_port_min - $latency_max}] $outputs
}

# -----------------------------------------------------------------------------
# Insertion delay of the built tree
# -----------------------------------------------------------------------------
proc tq_tree_latency {} {
  set pins [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock==1"]
  set latency_min ""
  set latency_max ""
  foreach pin $pins {
    set early [get_property $pin arrival_min_rise]
    set late  [get_property $pin arrival_max_rise]
    if { $early eq "" || $late eq "" } {
      continue
    }
    if { $latency_min eq "" || $early < $latency_min } {
      set latency_min $early
    }
    if { $latency_max eq "" || $late > $latency_max } {
      set latency_max $late
    }
  }
  if { $latency_min eq "" } {
    error "tq_tree_latency: no register clock pin has a clock arrival"
  }
  return [list $latency_min $latency_max]
}
