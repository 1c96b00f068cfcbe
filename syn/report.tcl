foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_db $env(DATABASE)
read_sdc $env(SDC)

# resets are unbuffered before placement, so only data paths are timed here
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
puts "synth: worst slack [sta::format_time [sta::worst_slack_cmd max] 1] ps at the slow corner"
puts "synth: total negative slack [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"
puts "synth: [llength [get_cells -hierarchical *]] cell instances"
report_design_area
