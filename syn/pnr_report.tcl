# =============================================================================
# pnr_report.tcl : per-corner slack and routing summary
# =============================================================================

set summary_file [file join $::env(REPORTS_DIR) 6_summary.rpt]
set summary [open $summary_file w]

# -----------------------------------------------------------------------------
# Slack per corner, in ps
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $summary [format "slack %-3s setup_worst %10.2f setup_total %12.2f hold_worst %10.2f hold_total %12.2f" \
    $corner \
    [worst_slack -max -corner $corner] \
    [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] \
    [total_negative_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# Nets with two or more pins and no wire
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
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
puts $summary [format "nets signal %d unrouted %d" $signal_nets $unrouted_nets]

# -----------------------------------------------------------------------------
# Cells, area and die
# -----------------------------------------------------------------------------
set cells 0
set macros 0
set cell_area 0.0
set units [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP CORE_SPACER}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
}

set die [$block getDieArea]
set core [$block getCoreArea]
set die_width [expr {double([$die dx]) / $units}]
set die_height [expr {double([$die dy]) / $units}]
set core_area [expr {double([$core dx]) * [$core dy] / ($units * $units)}]

puts $summary [format "cells %d macros %d area %.1f" $cells $macros $cell_area]
puts $summary [format "die %.2f x %.2f core_area %.1f utilization %.1f" \
  $die_width $die_height $core_area [expr {100.0 * $cell_area / $core_area}]]
close $summary
