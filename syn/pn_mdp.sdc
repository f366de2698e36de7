# CLOCK
# The ASAP7 libraries work in picoseconds, so 2500 is 400 MHz.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# INPUTS
# Inputs arrive by 30% of the cycle. The slot PCs feed the index folds and the
# memory addresses, and the issue, squash and flush ports feed the D1 search
# and kill, so each keeps 70% of the cycle.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs

# OUTPUTS
# Every output comes from a register and is due at 70% of the cycle.
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# RESET
# The raw reset only reaches the synchronizer's asynchronous clears, and its
# release is re-timed by the two flops, so it is not timed from the port.
set_false_path -from [get_ports rst_n]

# The synchronized reset stays unbuffered until placement builds its tree, so
# its recovery and removal checks are cut here and timed by the layout from
# clock tree synthesis on.
set_false_path -to [all_registers -async_pins]
