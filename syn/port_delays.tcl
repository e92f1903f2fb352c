# =============================================================================
# port_delays.tcl : port budgets referred to the clock tree
# =============================================================================
# Every port of a block or unit faces a flip-flop of a neighbour on the same
# clock tree, so a port's launch or capture edge is that neighbour's clock
# pin, one insertion delay after the ideal edge. Before the tree is built
# the edge is the ideal one. Afterwards the port delays refer to the clock
# pin of one of the design's own registers, the one whose arrival is
# nearest the mean arrival of all its registers at every corner, and the
# budgets are kept beyond that pin's arrival. The reference pin is timed
# per corner, so each corner sees the edge of its own tree.

# -----------------------------------------------------------------------------
# Budgets beyond the neighbour's clock edge
# -----------------------------------------------------------------------------
set ::tq_port_max 625
set ::tq_port_min 50

proc tq_data_inputs {} {
  return [delete_from_list [all_inputs] [get_ports clk]]
}

# With no reference pin the delays refer to the ideal edge
proc tq_port_delays { {reference ""} } {
  set inputs  [tq_data_inputs]
  set outputs [all_outputs]
  set edge    {}
  if { $reference ne "" } {
    set edge [list -reference_pin $reference]
  }

  # launch at the reference edge
  set_input_delay  -clock clk {*}$edge -max $::tq_port_max $inputs
  set_input_delay  -clock clk {*}$edge -min $::tq_port_min $inputs

  # capture at the reference edge
  set_output_delay -clock clk {*}$edge -max $::tq_port_max $outputs
  set_output_delay -clock clk {*}$edge -min $::tq_port_min $outputs
}

# -----------------------------------------------------------------------------
# Clock arrival of the registers per corner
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
  return [expr {($early + $late) / 2.0}]
}

proc tq_corners {} {
  if { ![info exists ::env(CORNERS)] || [llength $::env(CORNERS)] == 0 } {
    error "tq_corners: CORNERS names no corner"
  }
  return $::env(CORNERS)
}

# Returns a dict with, per corner, the mean rising clock arrival over the
# register clock pins, the earliest and latest arrival and the number of
# pins measured, and the number of pins, the pin of each name and the
# arrivals of every pin that has one at every corner, in ps.
proc tq_tree_latency {} {
  set pins [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock==1"]
  set arrivals [dict create]
  set result [dict create pins [llength $pins]]
  foreach pin $pins {
    dict set result pin [get_full_name $pin] $pin
  }
  foreach corner [tq_corners] {
    set total 0.0
    set count 0
    set earliest ""
    set latest ""
    foreach pin $pins {
      set arrival [tq_clock_arrival $pin $corner]
      if { $arrival eq "" } {
        continue
      }
      dict lappend arrivals [get_full_name $pin] $arrival
      set total [expr {$total + $arrival}]
      incr count
      if { $earliest eq "" || $arrival < $earliest } {
        set earliest $arrival
      }
      if { $latest eq "" || $arrival > $latest } {
        set latest $arrival
      }
    }
    if { $count == 0 } {
      error "tq_tree_latency: no register clock pin has a clock arrival at $corner"
    }
    dict set result corner $corner [list [expr {$total / $count}] $earliest $latest $count]
  }
  set corners [llength [tq_corners]]
  dict set result arrivals [dict filter $arrivals script {name values} {
    expr {[llength $values] == $corners}
  }]
  return $result
}

# -----------------------------------------------------------------------------
# Reference pin
# -----------------------------------------------------------------------------
# Returns the register clock pin whose arrival lies nearest the mean at
# every corner, and its largest distance from a corner's mean, in ps.
proc tq_reference_pin { tree } {
  set means {}
  foreach corner [tq_corners] {
    lappend means [lindex [dict get $tree corner $corner] 0]
  }
  set best ""
  set best_distance ""
  dict for {name values} [dict get $tree arrivals] {
    set distance 0.0
    foreach value $values mean $means {
      set distance [expr {max($distance, abs($value - $mean))}]
    }
    if { $best eq "" || $distance < $best_distance } {
      set best $name
      set best_distance $distance
    }
  }
  if { $best eq "" } {
    error "tq_reference_pin: no register clock pin has an arrival at every corner"
  }
  return [list $best $best_distance]
}

# Prints the tree and the reference edge at each corner and returns the pin
proc tq_tree_reference { label } {
  set tree [tq_tree_latency]
  lassign [tq_reference_pin $tree] reference distance
  set arrivals [dict get $tree arrivals $reference]
  foreach corner [tq_corners] arrival $arrivals {
    lassign [dict get $tree corner $corner] mean earliest latest count
    puts [format "%s: %s insertion delay %.1f ps (registers %.1f to %.1f ps,\
      %d of %d clock pins), reference edge %.1f ps" $label $corner $mean $earliest $latest \
      $count [dict get $tree pins] $arrival]
  }
  puts [format "%s: reference pin %s, %.1f ps from the mean at most" $label $reference $distance]
  return [dict get $tree pin $reference]
}
