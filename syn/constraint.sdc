# =============================================================================
# constraint.sdc : 320 MHz clock and port delays (ps)
# =============================================================================
current_design $::env(DESIGN_NAME)

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The resets are synchronous and are timed like any data input. Only the
# pre-placement check leaves them out, because they are not yet buffered.
source [file join [file dirname $::env(SDC_FILE)] port_delays.tcl]
tq_port_delays

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [tq_data_inputs]
set_load 2 [all_outputs]
