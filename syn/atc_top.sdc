# Timing constraints of atc_top

# One 64 MHz clock, which also runs the TCAM bus
set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk]

# Reference clock jitter and the skew left after the clock tree
set_clock_uncertainty -setup 0.30 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# Port groups
set tcam_inputs [get_ports {tcam_rsp_*}]
set tcam_outputs [get_ports {tcam_cmd_*}]
set lookup_inputs [get_ports {lookup_valid lookup_more lookup_key* lookup_table* lookup_parity lookup_tag*}]
set lookup_outputs [get_ports {lookup_ready result_*}]
set bus_inputs [get_ports -filter "direction == input" {s_axil_* m_axi_*}]
set bus_outputs [get_ports -filter "direction == output" {s_axil_* m_axi_* irq_*}]

# TCAM response. The device is off chip on the same clock, and the block
# registers the response as it enters. Max: device clock to output 4.5 ns,
# board 1.0 ns and input pad 1.5 ns. Min: device output hold 0.8 ns and board
# 0.2 ns.
set_input_delay -clock clk -max 7.0 $tcam_inputs
set_input_delay -clock clk -min 1.0 $tcam_inputs

# TCAM command, driven straight from registers. Max: output pad 2.0 ns, board
# 1.0 ns and device setup 1.5 ns. Min: the device hold time of 0.5 ns.
set_output_delay -clock clk -max 4.5 $tcam_outputs
set_output_delay -clock clk -min -0.5 $tcam_outputs

# Lookup request and result. The packet processor sits on the same die and
# both sides register these ports. Max: its clock to output or setup and a
# wire across the die, 2.0 ns. Min: its clock to output of 0.2 ns, and a hold
# time of 0.1 ns.
set_input_delay -clock clk -max 2.0 $lookup_inputs
set_input_delay -clock clk -min 0.2 $lookup_inputs
set_output_delay -clock clk -max 2.0 $lookup_outputs
set_output_delay -clock clk -min -0.1 $lookup_outputs

# AXI4-Lite, AXI4 and interrupts. The interconnect may put logic between its
# registers and these ports, so it is given 40% of the period on each side.
set_input_delay -clock clk -max [expr {0.4 * $clock_period}] $bus_inputs
set_input_delay -clock clk -min 0.2 $bus_inputs
set_output_delay -clock clk -max [expr {0.4 * $clock_period}] $bus_outputs
set_output_delay -clock clk -min -0.1 $bus_outputs

# Synchronous reset from a reset synchronizer register near the block
set_input_delay -clock clk -max 2.0 [get_ports rst_n]
set_input_delay -clock clk -min 0.2 [get_ports rst_n]

# Port drivers and loads. The pads of the TCAM bus sit outside the block, so
# every port sees a standard cell: a medium buffer driving each input, and
# 10 fF of pin and wire on each output.
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]
