# Hold repair buffer limit of a unit layout
# A unit cut out of the block can need more hold buffers than the resizer's
# default of 20 % of its instances, on every port that feeds a macro or
# leaves straight from a flop. The flow's helper is wrapped to pass the
# unit's own limit to every repair_timing call.
if { [info procs ame_repair_timing_flow] eq "" } {
  rename repair_timing_helper ame_repair_timing_flow
  proc repair_timing_helper { args } {
    ame_repair_timing_flow {*}$args -max_buffer_percent $::env(AME_MAX_BUFFER_PERCENT)
  }
}
