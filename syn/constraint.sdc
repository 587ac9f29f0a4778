current_design $::env(DESIGN_NAME)

set clk_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

set clock_port [get_ports -quiet clk]

# A block without a clock port (the operand bypass) is timed against a virtual
# clock of the same period. Its port delays count from the ideal edge, because
# the registers that launch and capture its paths all lie outside it on one tree.
if { [llength $clock_port] > 0 } {
  create_clock -name core_clock -period $clk_period $clock_port
} else {
  create_clock -name core_clock -period $clk_period
}
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays count from the clock pin of a register of the block, not from the
# ideal edge, because the registers beyond the ports hang on the same clock tree.
# Before the clock tree is built the reference pin has no latency.
set port_reference {}
if { [llength $clock_port] > 0 } {
  set clock_ref [lindex [all_registers -edge_triggered -clock_pins] 0]
  set port_reference [list -reference_pin $clock_ref]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock {*}$port_reference $data_inputs
set_input_delay -min $input_min -clock core_clock {*}$port_reference $data_inputs
set_output_delay -max $output_max -clock core_clock {*}$port_reference [all_outputs]
set_output_delay -min $output_min -clock core_clock {*}$port_reference [all_outputs]
