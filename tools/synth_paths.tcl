# worst paths of the restart's repair-cycle selection and of the late BTB way select, timed on
# the netlist that make synth wrote, with the same libraries and constraints
foreach lib $::env(PATHS_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PATHS_NETLIST)
link_design -as_written gm_ifu
read_sdc $::env(PATHS_SDC)

puts "== repair cycle: checkpoint output to the final-selection register"
report_checks -from [get_cells -quiet {u_iag.u_ckpt.u_ram.*u_macro}] \
  -to [get_cells -quiet {u_iag.gm_iag_*_q*}] -path_count 2
puts "== repair cycle: checkpoint output to the loop counts"
report_checks -from [get_cells -quiet {u_iag.u_ckpt.u_ram.*u_macro}] \
  -to [get_cells -quiet {u_lp.*}] -path_count 1
puts "== late way select: registered BTB entries to the final-selection register"
report_checks -from [get_cells -quiet {u_btb.gm_btb_out*_p0_q*}] \
  -to [get_cells -quiet {u_iag.gm_iag_*_q*}] -path_count 2
puts "== repair cycle: checkpoint output to the next block address"
report_checks -from [get_cells -quiet {u_iag.u_ckpt.u_ram.*u_macro}] \
  -to [get_cells -quiet {u_iag.gm_iag_pc_q*}] -path_count 1
puts "== late way select: registered BTB entries to the next block address"
report_checks -from [get_cells -quiet {u_btb.gm_btb_out*_p0_q*}] \
  -to [get_cells -quiet {u_iag.gm_iag_pc_q*}] -path_count 1
