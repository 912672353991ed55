# Arberth-ME timing constraints, times in ps

set clock_period 2500
set io_max_delay [expr {0.3 * $clock_period}]
set io_min_delay 0

create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Inputs and outputs
# rst_ni is timed as a data input. It is released synchronously to clk_i
# outside the block, so its deassertion must meet recovery and removal at
# every flop like any other input path.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_delay -clock core_clock $data_inputs
set_input_delay -min $io_min_delay -clock core_clock $data_inputs
set_output_delay -max $io_max_delay -clock core_clock [all_outputs]
set_output_delay -min $io_min_delay -clock core_clock [all_outputs]
