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
set inputs  [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]

set_input_delay  -clock clk -max 625 $inputs
set_input_delay  -clock clk -min  50 $inputs
set_output_delay -clock clk -max 625 $outputs
set_output_delay -clock clk -min  50 $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 $outputs
