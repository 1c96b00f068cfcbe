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

# worst slack over every path group (including recovery and removal) per corner
proc corner_slack {corner delay} {
  close [file tempfile file]
  report_checks -path_delay $delay -scenes $corner -format slack_only > $file
  set channel [open $file]
  set worst ""
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^\S+\s+(-?[0-9.]+)$} $line -> value] &&
        ($worst eq "" || $value < $worst)} {
      set worst $value
    }
  }
  close $channel
  file delete $file
  if {$worst eq ""} {
    error "no $delay slack at corner $corner"
  }
  return $worst
}

# the table rounds to 0.1 ps, so the sign-off check takes the unrounded worst
set slack {}
set worst ""
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set value [corner_slack $corner $delay]
    lappend slack [format %.1f $value]
    if {$worst eq "" || $value < $worst} {
      set worst $value
    }
  }
}

puts [format "pnr-row: %s %d %.1f %.1f %s %d %s" $::env(DESIGN_NICKNAME) $cells $area \
  [expr {100.0 * $area / $core_area}] [join $slack " "] $unrouted $worst]
