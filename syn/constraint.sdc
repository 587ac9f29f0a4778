current_design $::env(DESIGN_NAME)

set clk_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays count from the clock pin of a register of the block, not from the
# ideal edge, because the registers beyond the ports hang on the same clock tree.
# Before the clock tree is built the reference pin has no latency.
set clock_ref [lindex [all_registers -edge_triggered -clock_pins] 0]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock -reference_pin $clock_ref $data_inputs
set_input_delay -min $input_min -clock core_clock -reference_pin $clock_ref $data_inputs
set_output_delay -max $output_max -clock core_clock -reference_pin $clock_ref [all_outputs]
set_output_delay -min $output_min -clock core_clock -reference_pin $clock_ref [all_outputs]
