# Reset paths of a unit around the floorplan's timing repair
#
# Sourced before and after the floorplan step. The first call leaves the
# paths from rst_ni out and the second puts them back before the step writes
# its SDC, so every later step times them once the reset net is buffered.

if {![info exists ::ame_reset_paths_left_out]} {
  set_false_path -from [get_ports rst_ni]
  set ::ame_reset_paths_left_out 1
} else {
  unset_path_exceptions -from [get_ports rst_ni]
  unset ::ame_reset_paths_left_out
}
