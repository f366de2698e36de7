# CLOCK
# ASAP7 libraries work in picoseconds; 2500 ps is 400 MHz.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# INPUTS
# Inputs arrive by 30% of the cycle.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs

# OUTPUTS
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# RESET
# The raw reset only feeds the synchronizer's asynchronous clear, and its
# release is re-timed by the two flops, so it is not timed from the port.
set_false_path -from [get_ports rst_n]
