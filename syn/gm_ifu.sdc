# core clock, 400 MHz (times in ps)
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# the back end, L2, page walker and APB master launch and capture in registers of their own
set gm_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 900 $gm_inputs
set_input_delay -clock clk -min 50 $gm_inputs
set_output_delay -clock clk -max 900 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# rst_n is asserted asynchronously and released through the two-flop synchronizer of the
# block, so its path from the port is not timed. A unit laid out as its own top receives the
# synchronizer's output on rst_n, so the release into that unit is left untimed as well.
set_false_path -from [get_ports rst_n]
