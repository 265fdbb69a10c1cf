# worst slacks by corner and routing faults, read back by the report check
set report_file $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report_file w]

foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set slack [worst_slack $side -corner $corner]
    puts $channel [format "%s %s worst_slack %.2f" $corner $check $slack]
  }
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set open_nets 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets $open_nets"

set stdcells 0
set macros 0
set stdcell_area 0.0
set macro_area 0.0
set units [[$block getDb] getDbuPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr stdcells
    set stdcell_area [expr {$stdcell_area + $area}]
  }
}
puts $channel "standard_cells $stdcells"
puts $channel [format "standard_cell_area %.1f" $stdcell_area]
puts $channel "macros $macros"
puts $channel [format "macro_area %.1f" $macro_area]
close $channel
