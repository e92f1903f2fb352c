# =============================================================================
# signoff.tcl : per-corner timing and routing of the layout
# =============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/6_signoff.rpt
set paths $::env(REPORTS_DIR)/6_signoff_paths.rpt
proc section { report text } {
  set out [open $report a]
  puts $out $text
  close $out
}
close [open $report w]
close [open $paths w]

# -----------------------------------------------------------------------------
# Setup and hold per corner
# -----------------------------------------------------------------------------
# The flow's own metrics give only the worst slack over both corners.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    section $report "STA-SECTION $check $corner"
    report_checks -path_delay $delay -scenes $corner -format end -group_path_count 1 \
      -digits 2 >> $report
    section $report "STA-SECTION-END $check $corner"

    section $paths "Worst $check path at $corner"
    report_checks -path_delay $delay -scenes $corner -fields {slew cap fanout} \
      -digits 1 >> $paths
  }
}

# -----------------------------------------------------------------------------
# Clock tree and reference edge per corner
# -----------------------------------------------------------------------------
# The port delays refer to one register clock pin, chosen at the last
# repair. Its routed arrival is set beside the routed tree's mean.
source [file join [file dirname [info script]] port_delays.tcl]
set sdc [open $::env(RESULTS_DIR)/6_final.sdc]
set found [regexp -- {-reference_pin \[get_pins \{(.+?)\}\]} [read $sdc] -> reference]
close $sdc
if { !$found } {
  error "signoff.tcl: 6_final.sdc has no reference pin"
}
# names are compared without their escapes
set reference [string map {\\ ""} $reference]
set tree [tq_tree_latency]
set arrivals {}
dict for {name values} [dict get $tree arrivals] {
  if { [string map {\\ ""} $name] eq $reference } {
    set arrivals $values
  }
}
if { $arrivals eq "" } {
  error "signoff.tcl: reference pin $reference has no clock arrival"
}
section $report "STA-SECTION tree"
section $report "reference $reference"
foreach corner [tq_corners] arrival $arrivals {
  lassign [dict get $tree corner $corner] mean earliest latest count
  section $report [format "%s %.1f %.1f %.1f %.1f %d %d" $corner $arrival $mean $earliest \
    $latest $count [dict get $tree pins]]
}
section $report "STA-SECTION-END tree"

# -----------------------------------------------------------------------------
# Constraint coverage
# -----------------------------------------------------------------------------
section $report "STA-SECTION constraints"
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  -no_clock -multiple_clock -loops -generated_clocks >> $report
section $report "STA-SECTION-END constraints"

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# Nets with fewer than two terminals need no wire.
set nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    lappend unrouted [$net getName]
  }
}
section $report "STA-SECTION routing"
section $report "signal nets $nets"
section $report "unrouted nets [llength $unrouted]"
foreach name $unrouted {
  section $report "unrouted $name"
}
section $report "STA-SECTION-END routing"
