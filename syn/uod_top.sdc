# ============================================================================
# uod_top.sdc : timing constraints of the block
# ============================================================================

# ----------------------------------------------------------------------------
# Clock (ASAP7 times are in picoseconds)
# ----------------------------------------------------------------------------
set clk_period    2500
set io_delay_max  [expr {0.30 * $clk_period}]
set io_delay_min  [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# The strap org_x4 is timed with the other inputs, not cut. It is sampled at
# the first edge after the synchronized reset release, and nothing bounds how
# close to that edge the pin may settle.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_delay_max $data_inputs
set_input_delay  -clock clk -min $io_delay_min $data_inputs
set_output_delay -clock clk -max $io_delay_max [all_outputs]
set_output_delay -clock clk -min $io_delay_min [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# rst_n only reaches the asynchronous clear of the reset synchronizer, and the
# synchronized release is timed as an ordinary register path, so the port
# itself carries no timing requirement.
set_false_path -from [get_ports rst_n]

# ----------------------------------------------------------------------------
# Temperature code
# ----------------------------------------------------------------------------

# temp_code comes from the sensor's own oscillator and drives only the first
# flop of its two-flop synchronizer, so no path from the pin can meet a clk
# edge and the path is cut. The port keeps its input delays above. Skew
# between the bits needs no bound, because the range filter accepts a code
# only after 16 stable cycles.
set_false_path -from [get_ports {temp_code[*]}]
