# Timing constraints of both builds at 480 MHz. ASAP7 libraries time in ps.
set clk_period 2083
set clk_uncertainty 50
create_clock -name clk -period $clk_period [get_ports clk]

# Port clock
# A unit's neighbours sit on the same balanced clock tree as its own
# registers, so port delays count from the edge at the registers, not from the
# ideal edge at the clock port. They are timed against a virtual clock of the
# same period. Before clock tree synthesis both clocks are ideal and aligned.
# After it, the layout gives the virtual clock a source latency equal to the
# unit's own tree at WC (syn/pnr/port_clock.tcl), which every later step
# keeps, and the sign-off measures the routed tree for it again. Synthesis
# reads a virtual clock without latency as the edge at the registers.
create_clock -name clk_port -period $clk_period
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
# clock-to-output at BC, and its check asks for d >= 50 - 20 = 30 ps. A
# receiver counts on those 30 ps. Hold is timed at BC, where the tree takes
# about half its WC delay while the port clock keeps its one latency, so the
# layout widens the output minimum delay by the tree's difference between the
# corners (syn/pnr/port_clock.tcl). Inputs are then timed as written at WC and
# with that difference to spare at BC.
set port_out_min 20
set port_in_min 30

set_input_delay -max $port_in_max -clock clk_port [all_inputs -no_clocks]
set_input_delay -min $port_in_min -clock clk_port [all_inputs -no_clocks]
set_output_delay -max $port_out_max -clock clk_port [all_outputs]
set_output_delay -min $port_out_min -clock clk_port [all_outputs]

set_load 2.0 [all_outputs]

# Reset
# In a unit, rst_n is the output of the top's reset synchronizer, a flop on
# clk, so it keeps the port delays above and its recovery and removal checks
# are timed like data. Only at a top is rst_n the board's reset, with no
# timing relation to clk, and there it reaches nothing but the synchronizer's
# first flop, which samples it. That one arc is false. The pattern matches
# the flattened name of that flop (u_rst_sync.rst_meta_q), which only the tops
# contain, so no unit gets the exception.
set reset_sync_first [get_cells -quiet {u_rst_sync.rst_meta_q*}]
if {[llength $reset_sync_first] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync_first
}
