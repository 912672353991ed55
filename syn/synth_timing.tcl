# Setup timing of the synthesized netlist at the slow corner
#
# Run by make synth in openroad with ODB, SDC and REPORT set. The reset tree is only
# built at placement, so paths from the synchronized reset are left out here
# and timed after the clock tree instead.

source [file join [file dirname [info script]] read_unit.tcl]

# Synthesis leaves high-fanout nets unbuffered, which the flow repairs right
# after floorplan, so the same repair runs here before timing.
repair_design

set report [open $env(REPORT) w]
puts $report "worst setup slack [format %.1f [sta::worst_slack -max]] ps"
puts $report "total negative slack [format %.1f [sta::total_negative_slack -max]] ps"
close $report
report_checks -path_delay max -group_path_count 10 -format end -digits 1 >> $env(REPORT)
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1 >> $env(REPORT)
