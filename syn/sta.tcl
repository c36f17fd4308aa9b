# Static timing of the synthesized netlist, ideal clock and pin loads only
#
# Reads LIB_FILES, NETLIST, TOP and SDC_FILE from the environment.

foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
link_design $env(TOP)
read_sdc $env(SDC_FILE)

# Setup and hold summary, then the worst setup path
puts "worst setup slack [format %.3f [sta::worst_slack -max]]"
puts "total negative setup slack [format %.3f [sta::total_negative_slack -max]]"
puts "worst hold slack [format %.3f [sta::worst_slack -min]]"
report_checks -path_delay max -digits 3
