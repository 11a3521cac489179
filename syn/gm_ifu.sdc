# core clock, 400 MHz (times in ps)
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# port delays
# The back end, L2, page walker and APB master launch and capture in registers of their own,
# and inside the block every port of a unit is driven and captured by registers of other units
# on the same clock tree. The delays therefore count from the clock as it arrives at a flop of
# the unit, not from the ideal edge: after the clock tree is built this adds the insertion delay
# of each corner to the maximum and the minimum delay alike, and before it nothing. The median
# insertion at the flops of the routed layouts at commit a1af4ba (gm_signoff.rpt) was 443 ps
# slow and 241 ps fast in gm_iag, 205 and 114 ps in gm_align, and 167 and 91 ps in gm_itlb.
# Counted from the ideal edge, the inputs of gm_iag could change some 250 ps before its flops
# were clocked at the fast corner, and the hold buffers for that made up 1.8 ns of its 2.0 ns
# port paths at the slow corner. A virtual clock with a latency cannot stand in here, because
# one constraint mode times both corners and holds one latency for both.
# No common clock path is credited against the reference, so a path from an input to an output
# loses the gap between the late and early arrival there (21 ps slow in gm_itlb).
# The signoff report of each layout gives the figure that was added (port_clock_WC, _BC).
set gm_reference_flop [lindex [get_cells -filter "ref_name =~ DFF*"] 0]
set gm_reference [get_pins -of_objects $gm_reference_flop -filter "is_register_clock"]
set gm_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $gm_reference -max 900 $gm_inputs
set_input_delay -clock clk -reference_pin $gm_reference -min 50 $gm_inputs
set_output_delay -clock clk -reference_pin $gm_reference -max 900 [all_outputs]
set_output_delay -clock clk -reference_pin $gm_reference -min 50 [all_outputs]

# rst_n is asserted asynchronously and released through the two-flop synchronizer of the
# block, so its path from the port is not timed. A unit laid out as its own top receives the
# synchronizer's output on rst_n, so the release into that unit is left untimed as well.
set_false_path -from [get_ports rst_n]
