# Logic cells, worst slack at each corner and unrouted nets, after the final report
#
# Sourced by the flow's final report step, with the extracted parasitics
# loaded, so make pnr-report can read one line per figure.

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Logic cells, without macros and the fillers, taps and decaps
set physical [find_physical_only_masters]
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] && [$master getName] ni $physical} {
    incr cells
  }
}
puts $report "cells $cells"

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $report "$corner setup [sta::format_time [sta::worst_slack_scene $scene max] 1]"
  puts $report "$corner hold [sta::format_time [sta::worst_slack_scene $scene min] 1]"
}

# A signal net with two or more pins and no wire was left unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"

close $report

# Timing models for make sta-top
source [file join [file dirname [info script]] timing_model.tcl]
