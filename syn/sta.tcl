# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Resets are not buffered before placement, so their unbuffered fan-out
# would swamp every other path. Data pins only are timed here, and the
# layout times the resets once they are buffered.
set_false_path -from [get_ports {aresetn presetn}]
set_false_path -through [get_nets -quiet dp_rst_n]

set report $::env(REPORTS_DIR)/sta_synth.rpt
proc section {report text} {
  set out [open $report a]
  puts $out $text
  close $out
}
close [open $report w]

# -----------------------------------------------------------------------------
# Whole design
# -----------------------------------------------------------------------------
section $report "STA-SECTION summary"
report_worst_slack -max -digits 1 >> $report
report_tns -digits 1 >> $report
section $report "STA-SECTION-END summary"

section $report "STA-SECTION paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $report
section $report "STA-SECTION-END paths"

# -----------------------------------------------------------------------------
# Worst paths into each unit's registers
# -----------------------------------------------------------------------------
set registers [all_registers -edge_triggered]
foreach unit {ctrl ingress regbuf link vtxassoc puppi outsort} {
  set cells {}
  foreach register $registers {
    if {[string match "u_$unit/*" [get_full_name $register]]} {
      lappend cells $register
    }
  }
  section $report "STA-SECTION unit $unit"
  if {[llength $cells]} {
    report_checks -path_delay max -to $cells -group_path_count 3 -endpoint_path_count 1 \
      -fields {fanout} -digits 1 >> $report
  } else {
    section $report "No registers."
  }
  section $report "STA-SECTION-END unit $unit"
}
