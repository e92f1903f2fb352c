# =============================================================================
# port_delays.tcl : port budgets referred to the clock tree
# =============================================================================
# Every port of a block or unit faces a flip-flop of a neighbour on the same
# clock tree, so a port's launch or capture edge is that neighbour's clock
# pin, one insertion delay after the ideal edge. Before the tree is built
# the latency is zero. Afterwards the flow measures the insertion delay of
# the design's own tree at each corner, the mean clock arrival of its
# registers there, and the budgets are kept beyond that edge.
#
# One set of port delays holds at every corner, so each bound takes the
# corner's edge that is harder for it: the latest tree for the input
# maximum and the output minimum, the earliest for the input minimum and
# the output maximum. Every corner is then checked at least as strictly as
# with its own edge.

# -----------------------------------------------------------------------------
# Budgets beyond the neighbour's clock edge
# -----------------------------------------------------------------------------
set ::tq_port_max 625
set ::tq_port_min 50

proc tq_data_inputs {} {
  return [delete_from_list [all_inputs] [get_ports clk]]
}

proc tq_port_delays { early late {output_hold_guard 0} } {
  set inputs  [tq_data_inputs]
  set outputs [all_outputs]

  # launch one insertion delay after the ideal edge
  set_input_delay  -clock clk -max [expr {$::tq_port_max + $late}] $inputs
  set_input_delay  -clock clk -min [expr {$::tq_port_min + $early}] $inputs

  # capture one insertion delay after the ideal edge
  set_output_delay -clock clk -max [expr {$::tq_port_max - $early}] $outputs
  set_output_delay -clock clk -min [expr {$::tq_port_min - $late - $output_hold_guard}] $outputs
}

# -----------------------------------------------------------------------------
# Insertion delay of the built tree per corner
# -----------------------------------------------------------------------------
# Pin properties give the arrival over all corners, so the arrival of each
# register clock pin is read per corner from report_arrival.
proc tq_clock_arrival { pin corner } {
  sta::redirect_string_begin
  set failed [catch { report_arrival -scene $corner -digits 3 $pin } message]
  set text [sta::redirect_string_end]
  if { $failed } {
    error "tq_clock_arrival: [get_full_name $pin] at $corner: $message"
  }
  if { ![regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late] } {
    return {}
  }
  return [list $early $late]
}

# Returns a dict of corner to the mean rising clock arrival over the
# register clock pins, the earliest and latest arrival, the number of pins
# measured and the number of pins, in ps.
proc tq_tree_latency {} {
  if { ![info exists ::env(CORNERS)] || [llength $::env(CORNERS)] == 0 } {
    error "tq_tree_latency: CORNERS names no corner"
  }
  set pins [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock==1"]
  set result [dict create]
  foreach corner $::env(CORNERS) {
    set total 0.0
    set count 0
    set earliest ""
    set latest ""
    foreach pin $pins {
      set arrival [tq_clock_arrival $pin $corner]
      if { $arrival eq "" } {
        continue
      }
      lassign $arrival early late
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
      error "tq_tree_latency: no register clock pin has a clock arrival at $corner"
    }
    dict set result $corner [list [expr {$total / $count}] $earliest $latest $count [llength $pins]]
  }
  return $result
}

# Prints each corner's tree and returns the earliest and latest mean
proc tq_tree_edges { label } {
  set tree [tq_tree_latency]
  set means {}
  dict for {corner figures} $tree {
    lassign $figures mean earliest latest count total
    puts [format "%s: insertion delay at %s %.1f ps (registers %.1f to %.1f ps,\
      %d of %d clock pins)" $label $corner $mean $earliest $latest $count $total]
    lappend means $mean
  }
  set means [lsort -real $means]
  return [list [lindex $means 0] [lindex $means end]]
}
