# Timing constraints of both builds at 480 MHz. ASAP7 libraries time in ps.
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: a third of the period outside the block, min and max
set_input_delay -max 700 -clock clk [all_inputs]
set_input_delay -min 50 -clock clk [all_inputs]
set_output_delay -max 700 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

set_load 2.0 [all_outputs]

# The reset is asserted asynchronously and released through the two-flop
# synchronizer, so its port path has no cycle relation to clk
set_false_path -from [get_ports rst_n]
