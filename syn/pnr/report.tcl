# one row of the layout table, run through the flow's `run` target in a unit's work folder
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# cells and area without fill, tap and decap cells
set cells 0
set area 0.0
set core_area [expr {[[$block getCoreArea] area] / 1.0e6}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [string match "TAPCELL*" [$master getName]] ||
      [string match "DECAP*" [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight] / 1.0e6}]
}

# signal nets with two or more terminals and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set slack {}
foreach corner $::env(CORNERS) {
  lappend slack [format %.1f [sta::worst_slack_corner $corner max]]
  lappend slack [format %.1f [sta::worst_slack_corner $corner min]]
}

puts [format "pnr-row: %s %d %.1f %.1f %s %d" $::env(DESIGN_NAME) $cells $area \
  [expr {100.0 * $area / $core_area}] [join $slack " "] $unrouted]
