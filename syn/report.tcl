foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
link_design ppl_fft_top
read_sdc $env(SDC)

# resets are unbuffered before placement, so only data paths are timed here
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
set cells [llength [get_cells -hierarchical *]]
puts "synth: worst slack [format %.1f [sta::worst_slack_cmd max]] ps at the slow corner"
puts "synth: total negative slack [format %.1f [sta::total_negative_slack_cmd max]] ps"
puts "synth: $cells cell instances"
report_design_area
