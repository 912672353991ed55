# Arberth-ME timing constraints for the top and for every layout unit, times in ps

set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Boundary budget
# The maximum delays give 40 % of the period to the other side of a port: the
# neighbouring unit's clock-to-output and logic up to its port plus the top
# level wire for an input, and the wire plus the neighbour's logic and setup
# for an output. The minimum input delay is the neighbour's fastest
# clock-to-output, and the minimum output delay of zero allows a neighbour
# that captures with no logic in front of its flop. Both sides of a boundary
# assume 60 % for themselves, so a path that uses its full share in both
# units can still fail when the top is assembled.
set io_max_delay [expr {0.4 * $clock_period}]
set io_min_input_delay 20
set io_min_output_delay 0

# A unit's ports are timed from the clock pin of one of its own flops. The
# neighbours sit on the same clock tree, so the delays then move with the
# tree's insertion delay at each corner. Timed from the ideal clock, every
# input would need about 180 ps of hold buffers at the slow corner.
set top [expr {[current_design] eq "ame_top"}]
# The reference is a standard-cell flop, never a macro, because a macro's
# clock pin sits at the end of a long branch of the tree and its insertion
# delay would be charged to every port.
set reference {}
if {!$top} {
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![string match fakeram* [get_property [get_cells -of_objects $pin] ref_name]]} {
      set reference [list -reference_pin $pin]
      break
    }
  }
}

# Inputs and outputs
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max $io_max_delay -clock core_clock {*}$reference $data_inputs
set_input_delay -min $io_min_input_delay -clock core_clock {*}$reference $data_inputs
set_output_delay -max $io_max_delay -clock core_clock {*}$reference [all_outputs]
set_output_delay -min $io_min_output_delay -clock core_clock {*}$reference [all_outputs]

# Registered neighbours
# An input listed here is driven by a flop of the neighbouring unit through at
# most two gates of its own and a 2:1 select in the glue, so its budget is 15 %
# of the period (clock-to-output, those gates and the wire) rather than 40 %.
# The top-of-book select comes from the match engine's held messages
# (msg_q of the front stage and req_q of the control unit) through the
# opposite-side inversion and the front's select. The level request comes
# from the head register of the match engine's level channel, and the top of
# book of every pair straight from the summary unit's registers.
set registered_inputs {
  ame_level_summary {tob_instr_i* tob_side_i*}
  ame_level_entry {req_i* tob_valid_i* tob_slot_i*}
}
if {[dict exists $registered_inputs [current_design]]} {
  set ports [get_ports [dict get $registered_inputs [current_design]]]
  set_input_delay -max [expr {0.15 * $clock_period}] -clock core_clock {*}$reference $ports
}

# Reset
if {$top} {
  # rst_ni only reaches the asynchronous inputs of the two synchronizer flops,
  # which assert at any time and release on the clock inside the block.
  set_false_path -from [get_ports rst_ni]
} else {
  # In a unit rst_ni is the synchronizer's output, released on the clock, so
  # its recovery and removal checks are timed with the data budget.
  set reset [get_ports rst_ni]
  set_input_delay -max $io_max_delay -clock core_clock {*}$reference $reset
  set_input_delay -min $io_min_input_delay -clock core_clock {*}$reference $reset
}
