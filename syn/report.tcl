foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_db $env(DATABASE)
read_sdc $env(SDC)

# unit table, parents ahead of their children
set units {
  {0 "descriptor queue" u_job_queue}
  {0 "dma" u_dma}
  {1 "read side" u_dma/u_read}
  {1 "write side" u_dma/u_write}
  {0 "load" u_load}
  {1 "load window" u_load/u_window}
  {1 "load map" u_load/u_map}
  {0 "compute" u_compute}
  {1 "twiddle" u_compute/u_twiddle}
  {1 "butterfly" u_compute/u_butterfly}
  {2 "operands" u_compute/u_butterfly/gen_operand}
  {2 "multipliers" u_compute/u_butterfly/gen_cmul}
  {2 "kernel" u_compute/u_butterfly/u_kernel}
  {3 "radix-3 kernels" u_compute/u_butterfly/u_kernel/gen_radix3}
  {3 "radix-5 kernel" u_compute/u_butterfly/u_kernel/u_radix5}
  {2 "store" u_compute/u_butterfly/gen_store}
  {1 "address generators" u_compute/g_gen}
  {1 "peak and range" u_compute/u_bfp u_compute/u_range}
  {1 "fifos" u_compute/u_track_fifo u_compute/u_result_fifo}
  {0 "drain" u_drain}
  {1 "drain window" u_drain/u_window}
  {1 "drain index" u_drain/u_index}
  {1 "convert and peak" u_drain/u_convert u_drain/u_peak u_drain/u_out_shift}
  {0 "buffer pool" u_buffer_pool}
  {1 "banks" u_buffer_pool/g_buffer}
  {0 "registers" u_regs}
  {0 "plan" u_plan}
  {0 "completion" u_completion}
}

proc normal_name {name} {
  return [string map {\\ "" . /} $name]
}

proc under {name prefix} {
  if {[string first $prefix $name] != 0} {
    return 0
  }
  set next [string index $name [string length $prefix]]
  return [expr {$next eq "/" || $next eq "\["}]
}

proc unit_of {name} {
  set name [normal_name $name]
  set found "top level"
  foreach unit $::units {
    foreach prefix [lrange $unit 2 end] {
      if {[under $name $prefix]} {
        set found [lindex $unit 1]
      }
    }
  }
  return $found
}

# cells and area per unit
set block [ord::get_db_block]
set total_cells 0
set total_area 0.0
set macro_cells 0
set macro_area 0.0
set index 0
foreach unit $units {
  set unit_cells($index) 0
  set unit_area($index) 0.0
  set unit_flops($index) 0
  incr index
}
set total_flops 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  incr total_cells
  set total_area [expr {$total_area + $area}]
  if {[$master isBlock]} {
    incr macro_cells
    set macro_area [expr {$macro_area + $area}]
  }
  set sequential [expr {[$master isSequential] && ![$master isBlock]}]
  incr total_flops $sequential
  set name [normal_name [$inst getName]]
  set index 0
  foreach unit $units {
    foreach prefix [lrange $unit 2 end] {
      if {[under $name $prefix]} {
        incr unit_cells($index)
        incr unit_flops($index) $sequential
        set unit_area($index) [expr {$unit_area($index) + $area}]
        break
      }
    }
    incr index
  }
}

puts ""
puts "synth: cells and area per unit, each row including the rows indented below it"
set row "  %-26s %-50s %8s %7s %10s %6s"
puts [format $row unit instance cells flops "area um2" "area%"]
set index 0
set top_cells $total_cells
set top_flops $total_flops
set top_area $total_area
foreach unit $units {
  set label "[string repeat {  } [lindex $unit 0]][lindex $unit 1]"
  puts [format $row $label [join [lrange $unit 2 end] " "] $unit_cells($index) $unit_flops($index) \
    [format %.1f $unit_area($index)] [format %.1f [expr {100.0 * $unit_area($index) / $total_area}]]]
  if {[lindex $unit 0] == 0} {
    incr top_cells [expr {-$unit_cells($index)}]
    incr top_flops [expr {-$unit_flops($index)}]
    set top_area [expr {$top_area - $unit_area($index)}]
  }
  incr index
}
puts [format $row "top level" "" $top_cells $top_flops [format %.1f $top_area] \
  [format %.1f [expr {100.0 * $top_area / $total_area}]]]
puts [format $row "sram macros" "fakeram*" $macro_cells 0 [format %.1f $macro_area] \
  [format %.1f [expr {100.0 * $macro_area / $total_area}]]]
puts [format $row "total" "" $total_cells $total_flops [format %.1f $total_area] 100.0]

# twiddle table cones
# each cone stops at the port's address register, so it holds the port's tables and
# sign restore but not the stage-1 folding
puts ""
puts "synth: twiddle ports, cells in the fanin cone of each output register"
set twiddle_width [expr {2 * 18}]
for {set port 0} {$port < 7} {incr port} {
  set pins {}
  for {set bit [expr {$port * $twiddle_width}]} {$bit < ($port + 1) * $twiddle_width} {incr bit} {
    set pin [get_pins -quiet "u_compute/u_twiddle/twiddle_o\\\[$bit\\\]\$_DFF_P_/D"]
    if {$pin ne ""} {
      lappend pins $pin
    }
  }
  if {[llength $pins] == 0} {
    puts "  port $port: output registers not found"
    continue
  }
  puts [format "  port %d %8d cells" $port [llength [get_fanin -to $pins -flat -only_cells]]]
}

# worst endpoints
set clock_ports {}
set data_ports {}
foreach port [all_inputs -no_clocks] {
  lappend data_ports [get_full_name $port]
}
foreach port [all_inputs] {
  if {[lsearch -exact $data_ports [get_full_name $port]] < 0} {
    lappend clock_ports [get_full_name $port]
  }
}

proc pin_cell {name} {
  set slash [string last / $name]
  if {$slash < 0} {
    return ""
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

# path pins run from the endpoint back to the clock port, so a register launch is
# taken from the clock pin next to that port
proc path_summary {path_end} {
  set names {}
  foreach pin [[$path_end path] pins] {
    lappend names [get_full_name $pin]
  }
  set end_name [lindex $names 0]
  set start_name [lindex $names end]
  if {[lsearch -exact $::clock_ports $start_name] >= 0 && [llength $names] > 2} {
    set start_name [lindex $names end-1]
  }
  set start_cell [pin_cell $start_name]
  set end_cell [pin_cell $end_name]
  set cells {}
  foreach name $names {
    set cell [pin_cell $name]
    if {$cell ne "" && $cell ne $start_cell && $cell ne $end_cell && [lsearch -exact $cells $cell] < 0} {
      lappend cells $cell
    }
  }
  return [list [sta::time_sta_ui [$path_end slack]] [llength $cells] $start_name $end_name]
}

puts ""
puts "synth: worst setup endpoints at the slow corner"
puts [format "  %9s %6s  %-20s %-20s %s" "slack ps" levels "start unit" "end unit" "start -> end"]
foreach path_end [find_timing_paths -path_delay max -group_path_count 25 -endpoint_path_count 1 -sort_by_slack] {
  lassign [path_summary $path_end] slack levels start_name end_name
  puts [format "  %9.1f %6d  %-20s %-20s %s -> %s" $slack $levels [unit_of $start_name] [unit_of $end_name] \
    $start_name $end_name]
}

# near-critical endpoints by unit
set margin 500.0
puts ""
puts "synth: endpoints within [format %.0f $margin] ps of failing, by end unit"
puts [format "  %-20s %9s %8s %9s %6s  %s" "end unit" endpoints failing "worst ps" levels "start unit of the worst"]
set near [find_timing_paths -path_delay max -group_path_count 50000 -endpoint_path_count 1 \
  -slack_max $margin]
foreach path_end $near {
  lassign [path_summary $path_end] slack levels start_name end_name
  set key [unit_of $end_name]
  if {![info exists near_count($key)]} {
    set near_count($key) 0
    set near_failing($key) 0
    set near_worst($key) $slack
    set near_levels($key) $levels
    set near_start($key) [unit_of $start_name]
  }
  incr near_count($key)
  if {$slack < 0.0} {
    incr near_failing($key)
  }
  if {$slack < $near_worst($key)} {
    set near_worst($key) $slack
    set near_levels($key) $levels
    set near_start($key) [unit_of $start_name]
  }
}
foreach key [lsort [array names near_count]] {
  puts [format "  %-20s %9d %8d %9.1f %6d  %s" $key $near_count($key) $near_failing($key) $near_worst($key) \
    $near_levels($key) $near_start($key)]
}

# rst_ni paths by the kind of pin they end at
# the reset net is ideal here (no driver, no wire and no buffers), so the recovery and removal
# figures hold only for the logic between the port and the pins
puts ""
puts "synth: paths from rst_ni at the slow corner"
puts [format "  %-20s %9s %10s %10s  %s" "end" endpoints "setup ps" "hold ps" "worst setup end"]
set reset_port [get_ports rst_ni]
set reset_setup {}
set reset_hold {}
set async_pins [all_registers -async_pins]
# all_registers -data_pins also returns the reset and set pins, so they are taken out of that row
set reset_ends [list \
  "output ports" [all_outputs] \
  "register data pins" [delete_from_list [all_registers -data_pins] $async_pins] \
  "register reset pins" $async_pins]
foreach {label pins} $reset_ends {
  # every search frees the paths of the one before, so the hold slack is read off first
  set hold_paths [find_timing_paths -from $reset_port -to $pins -path_delay min \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $hold_paths] == 0} {
    puts "synth: no rst_ni hold path to the $label"
    exit 1
  }
  set hold_slack [[lindex $hold_paths 0] slack]
  set setup_paths [find_timing_paths -from $reset_port -to $pins -path_delay max \
    -group_path_count 200000 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $setup_paths] == 0} {
    puts "synth: no rst_ni setup path to the $label"
    exit 1
  }
  set worst_setup [lindex $setup_paths 0]
  lappend reset_setup [$worst_setup slack]
  lappend reset_hold $hold_slack
  puts [format "  %-20s %9d %10.3f %10.3f  %s" $label [llength $setup_paths] \
    [sta::time_sta_ui [$worst_setup slack]] [sta::time_sta_ui $hold_slack] \
    [get_full_name [$worst_setup pin]]]
  if {$label eq "register data pins"} {
    foreach path_end $setup_paths {
      set key [unit_of [get_full_name [$path_end pin]]]
      set slack [sta::time_sta_ui [$path_end slack]]
      if {![info exists reset_count($key)]} {
        set reset_count($key) 0
        set reset_worst($key) $slack
      }
      incr reset_count($key)
      set reset_worst($key) [expr {min($reset_worst($key), $slack)}]
    }
  }
}
puts ""
puts "synth: rst_ni paths to register data pins, by end unit"
puts [format "  %-20s %9s %10s" "end unit" endpoints "setup ps"]
foreach key [lsort [array names reset_count]] {
  puts [format "  %-20s %9d %10.3f" $key $reset_count($key) $reset_worst($key)]
}
puts ""
report_checks -from $reset_port -path_delay max -format full_clock_expanded
report_checks -from $reset_port -path_delay min -format full_clock_expanded
puts "synth: rst_ni worst slack [format %.3f [sta::time_sta_ui [tcl::mathfunc::min {*}$reset_setup]]] ps setup,\
 [format %.3f [sta::time_sta_ui [tcl::mathfunc::min {*}$reset_hold]]] ps hold at the slow corner"

puts ""
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
puts "synth: worst slack [sta::format_time [sta::worst_slack_cmd max] 3] ps at the slow corner"
puts "synth: total negative slack [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"
puts "synth: [llength [get_cells -hierarchical *]] cell instances"
report_design_area
