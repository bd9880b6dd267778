# Timing constraints of both builds at 480 MHz. ASAP7 libraries time in ps.
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: a third of the period outside the block, min and max, on
# every port but the clock
set_input_delay -max 700 -clock clk [all_inputs -no_clocks]
set_input_delay -min 50 -clock clk [all_inputs -no_clocks]
set_output_delay -max 700 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

set_load 2.0 [all_outputs]

# Reset port: asserted asynchronously and released only through the two-flop synchronizer
set_false_path -from [get_ports rst_n]
