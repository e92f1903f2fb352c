# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================
source $::env(PLATFORM_TCL)
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Resets are not buffered before placement, so their unbuffered fan-out
# would swamp every other path. Only data pins are timed here, and the
# layout times the resets once they are buffered.
set reset_ports [get_ports {aresetn presetn}]
set reset_nets [get_nets -quiet *rst_n]
set_false_path -from $reset_ports
if { [llength $reset_nets] } {
  set_false_path -through $reset_nets
}

set report $::env(REPORTS_DIR)/sta_synth.rpt
set paths $::env(REPORTS_DIR)/sta_synth_paths.rpt
proc section { report text } {
  set out [open $report a]
  puts $out $text
  close $out
}
close [open $report w]
close [open $paths w]

# -----------------------------------------------------------------------------
# Units and untimed nets
# -----------------------------------------------------------------------------
section $report "STA-SECTION units"
foreach unit $::env(TQ_UNITS) module $::env(TQ_UNIT_MODULES) {
  section $report "$unit $module"
}
section $report "STA-SECTION-END units"

section $report "STA-SECTION untimed"
foreach object [concat $reset_ports $reset_nets] {
  section $report [get_full_name $object]
}
section $report "STA-SECTION-END untimed"

# -----------------------------------------------------------------------------
# Whole design
# -----------------------------------------------------------------------------
section $report "STA-SECTION design"
report_checks -path_delay max -format end -group_path_count 1 -digits 1 >> $report
section $report "STA-SECTION-END design"

section $paths "Worst paths of the design"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $paths

# -----------------------------------------------------------------------------
# Worst paths into each unit's registers
# -----------------------------------------------------------------------------
set registers [all_registers -edge_triggered]
foreach unit $::env(TQ_UNITS) {
  set cells {}
  foreach register $registers {
    if { [string match "$unit/*" [get_full_name $register]] } {
      lappend cells $register
    }
  }
  section $report "STA-SECTION unit $unit"
  if { [llength $cells] } {
    report_checks -path_delay max -to $cells -format end -group_path_count 1 \
      -digits 1 >> $report
    section $paths "\nWorst paths into $unit"
    report_checks -path_delay max -to $cells -group_path_count 3 -endpoint_path_count 1 \
      -fields {fanout} -digits 1 >> $paths
  } else {
    section $report "No registers."
  }
  section $report "STA-SECTION-END unit $unit"
}
