# core clock, 400 MHz (times in ps)
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# the block holds the reset synchronizer, a unit laid out as its own top does not
set gm_sync [get_cells -quiet -hierarchical *gm_rst_sync_q*]
set gm_block [expr { [llength $gm_sync] > 0 }]

# port budgets
# The back end launches its resolve, commit and serializing requests from registers of its own,
# so at those inputs of the block its side holds only the clock-to-output delay and the wire
# across the core, 500 ps. The restart of a mispredict uses them combinationally in the cycle of
# the request, so they get no wider budget. L2, the page walker, the APB master and decode
# keep 900 ps of the cycle at their side of the other ports, and every output is timed against
# 900 ps at the receiving side.
# At a port of a unit the other side is another unit, so the maximum input and output delays
# add up to the cycle less the uncertainty, and a path from a register of one unit to a register
# of the next fits when both units meet their budgets. A path from an input to an output of a
# unit then has no time in the unit's own run, and the layout of the whole block times it.
# Every input may change 50 ps after the clock at the earliest, and every output holds its
# value for those 50 ps, so the minimum output delay is the negative of the minimum input delay.
if { $gm_block } {
  set gm_input_max 900
  set gm_output_max 900
} else {
  set gm_input_max 1225
  set gm_output_max 1225
}
set gm_registered_input_max 500
set gm_hold_min 50

# Both sides sit on the same clock tree, so the delays count from the clock as it arrives at a
# flop of the top, not from the ideal edge: after the clock tree is built each corner's
# insertion delay is added to the maximum and the minimum delay alike. A virtual clock with a
# latency cannot stand in here, because one constraint mode times both corners and holds one
# latency for both. No common clock path is credited against the reference, so a path from an
# input to an output loses the gap between the late and early arrival there. The signoff
# report of each layout gives the figure that was added (port_clock_WC, _BC).
set gm_reference_flop [lindex [get_cells -filter "ref_name =~ DFF*"] 0]
set gm_reference [get_pins -of_objects $gm_reference_flop -filter "is_register_clock"]
set gm_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $gm_reference -max $gm_input_max $gm_inputs
if { $gm_block } {
  set gm_registered_inputs [get_ports {gm_ifu_res_* gm_ifu_cmt_* gm_ifu_ser_*}]
  set_input_delay -clock clk -reference_pin $gm_reference -max $gm_registered_input_max $gm_registered_inputs
}
set_input_delay -clock clk -reference_pin $gm_reference -min $gm_hold_min $gm_inputs
set_output_delay -clock clk -reference_pin $gm_reference -max $gm_output_max [all_outputs]
set_output_delay -clock clk -reference_pin $gm_reference -min [expr { -$gm_hold_min }] [all_outputs]

# port drive and load
# Inputs are driven by the platform's hold buffer, and each output carries four of its inputs
# (BUFx2 A is 0.51 fF slow and 0.58 fF fast).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $gm_inputs
set_load 2.3 [all_outputs]

# rst_n of the block is asserted asynchronously and released through the two-flop
# synchronizer, so only its path into the synchronizer is cut. The synchronizer's output, the
# rst_n of every unit, is timed as data and for recovery and removal at every flop it resets.
if { $gm_block } {
  set_false_path -from [get_ports rst_n] -to $gm_sync
}
