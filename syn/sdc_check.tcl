# Reads the synthesized netlist and the constraints in OpenSTA, as layout does
foreach lib $::env(SDC_CHECK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SDC_CHECK_NETLIST)
link_design $::env(SDC_CHECK_TOP)

puts "sdc read begin"
read_sdc $::env(SDC_CHECK_SDC)
puts "sdc read end"

check_setup -verbose
