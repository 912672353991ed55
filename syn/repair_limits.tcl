# Hold repair buffer limit of a unit layout
# A unit that is mostly macros, such as ame_level_leaf, needs a hold buffer
# on nearly every macro data pin that its ports drive, which is more than
# the resizer's default of 20 % of the instances. The flow's helper is
# wrapped to pass the unit's own limit to every repair_timing call.
if { [info procs ame_repair_timing_flow] eq "" } {
  rename repair_timing_helper ame_repair_timing_flow
  proc repair_timing_helper { args } {
    ame_repair_timing_flow {*}$args -max_buffer_percent $::env(AME_MAX_BUFFER_PERCENT)
  }
}
