# Setup timing of the synthesized netlist at the slow corner
#
# Run by make synth in openroad with ODB, SDC and REPORT set. The reset tree is only
# built at placement, so paths from the synchronized reset are left out here
# and timed after the clock tree instead.

set platform $env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
foreach lib [glob $platform/lib/NLDM/fakeram7_*.lib] {
  read_liberty $lib
}
read_db $env(ODB)
read_sdc $env(SDC)
set_false_path -from [get_cells -hier *u_reset_sync*]

# Synthesis leaves high-fanout nets unbuffered, which the flow repairs right
# after floorplan, so the same repair runs here before timing.
repair_design

set report [open $env(REPORT) w]
puts $report "worst setup slack [format %.1f [sta::worst_slack -max]] ps"
puts $report "total negative slack [format %.1f [sta::total_negative_slack -max]] ps"
close $report
report_checks -path_delay max -group_path_count 10 -format end -digits 1 >> $env(REPORT)
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1 >> $env(REPORT)
