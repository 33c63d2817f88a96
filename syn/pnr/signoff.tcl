# =============================================================================
# signoff.tcl : per-corner slack and routing figures of a unit
# =============================================================================

set report [open $::env(REPORTS_DIR)/signoff.rpt w]

# =============================================================================
# Slack at each corner
# =============================================================================

foreach corner $::env(CORNERS) {
  puts $report [format "setup_slack %s %.4f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_slack %s %.4f" $corner [worst_slack -min -corner $corner]]
  puts $report [format "setup_tns %s %.4f" $corner [total_negative_slack -max -corner $corner]]
  puts $report [format "hold_tns %s %.4f" $corner [total_negative_slack -min -corner $corner]]
}

# =============================================================================
# Routing
# =============================================================================

set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET SCAN ANALOG TIEOFF}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"

# =============================================================================
# Size
# =============================================================================

set cells 0
set cell_area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}
set die [$block getDieArea]
set die_width [ord::dbu_to_microns [expr {[$die xMax] - [$die xMin]}]]
set die_height [ord::dbu_to_microns [expr {[$die yMax] - [$die yMin]}]]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "cell_area %.1f" $cell_area]
puts $report [format "die_area %.1f" [expr {$die_width * $die_height}]]
close $report

# =============================================================================
# Worst paths at each corner
# =============================================================================

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} -digits 3 > $::env(REPORTS_DIR)/signoff_${corner}_${delay}.rpt
  }
}
