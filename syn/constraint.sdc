# Arberth-ME timing constraints for the top and for every layout unit, times in ps

set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Boundary budget
# The maximum delays give 40 % of the period to the other side of a port: the
# neighbouring unit's clock-to-output and logic up to its port plus the top
# level wire for an input, and the wire plus the neighbour's logic and setup
# for an output. The minimum input delay is the neighbour's fastest
# clock-to-output at the fast corner, and the minimum output delay of zero
# allows a neighbour that captures with no logic in front of its flop. Both
# sides of a boundary assume 60 % for themselves, so a path that uses its full
# share in both units can still fail when the top is assembled.
set io_max_delay [expr {0.4 * $clock_period}]
set io_min_input_delay 20
set io_min_output_delay 0

# Inputs and outputs
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max $io_max_delay -clock core_clock $data_inputs
set_input_delay -min $io_min_input_delay -clock core_clock $data_inputs
set_output_delay -max $io_max_delay -clock core_clock [all_outputs]
set_output_delay -min $io_min_output_delay -clock core_clock [all_outputs]

# Reset
if {[current_design] eq "ame_top"} {
  # rst_ni only reaches the asynchronous inputs of the two synchronizer flops,
  # which assert at any time and release on the clock inside the block.
  set_false_path -from [get_ports rst_ni]
} else {
  # In a unit rst_ni is the synchronizer's output, released on the clock, so
  # its recovery and removal checks are timed with the data budget.
  set_input_delay -max $io_max_delay -clock core_clock [get_ports rst_ni]
  set_input_delay -min $io_min_input_delay -clock core_clock [get_ports rst_ni]
}
