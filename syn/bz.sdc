# Timing constraints of both builds at 480 MHz. ASAP7 libraries time in ps.
set clk_period 2083
set clk_uncertainty 50
create_clock -name clk -period $clk_period [get_ports clk]

# Port clock
# A unit's neighbours sit on the same balanced clock tree as its own
# registers, so port delays count from the edge at the registers, not from the
# ideal edge at the clock port. We time them against a virtual clock whose
# source latency is the tree's insertion delay at WC, one figure for every
# unit. 720 ps covers the deepest tree that a unit builds on its own (695 to
# 706 ps in the solver column), as a top-level tree balances every unit to its
# deepest one, and the layout's clock tree synthesis builds every smaller
# unit's tree up to it. Before the tree is built, the real clock carries the
# same figure as network latency, so synthesis and placement see the two
# clocks aligned. Propagating the real clock drops that network latency, while
# the source latency of the virtual clock stays.
set clk_tree 720
create_clock -name clk_port -period $clk_period
set_clock_latency $clk_tree [get_clocks clk]
set_clock_latency -source $clk_tree [get_clocks clk_port]
set_clock_uncertainty $clk_uncertainty [get_clocks {clk clk_port}]

# Maximum port delays
# The old delays of 700 ps from the ideal edge, on the trees of about 540 ps
# of the old layouts, were 1,240 ps on outputs (700 + 540) and 160 ps on
# inputs (700 - 540) in register terms. Outputs keep 1,240, so the driver has
# 2,083 - 50 - 1,240 = 793 ps from its clock to the port. Inputs are tightened
# until a driver and a receiver that both just meet their budgets leave the
# wire margin of 150 ps:
#   793 + (2,083 - 50 - 945) + 150 = 793 + 1,088 + 150 = 2,031 <= 2,083 - 50
# that is, output and input delay together at least the period less the
# uncertainty plus the wire margin (1,240 + 945 = 2,185 >= 2,183).
set port_out_max 1240
set port_in_max 945

# Minimum port delays
# The hold uncertainty of a connection is covered once. A driver holds its
# outputs at least 30 ps after its edge, just under the fastest flop's
# clock-to-output at BC, and a receiver counts on those 30 ps. Hold is timed
# at BC, where the tree takes about half its WC delay while the virtual clock
# keeps its one latency. The output minimum delay takes up that difference:
# with the tree at 360 ps at BC the driver's check asks for
#   360 + d >= 720 - 380 + 50, so d >= 30 ps after its own edge
# and its check at WC asks for nothing. Inputs are timed as written at WC and
# with 360 ps to spare at BC.
set port_out_min [expr {$clk_tree / 2 + 20}]
set port_in_min 30

set_input_delay -max $port_in_max -clock clk_port [all_inputs -no_clocks]
set_input_delay -min $port_in_min -clock clk_port [all_inputs -no_clocks]
set_output_delay -max $port_out_max -clock clk_port [all_outputs]
set_output_delay -min $port_out_min -clock clk_port [all_outputs]

set_load 2.0 [all_outputs]

# Reset port: asserted asynchronously and released only through the two-flop synchronizer
set_false_path -from [get_ports rst_n]
