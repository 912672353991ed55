# Arberth-ME timing constraints, times in ps

set clock_period 2500
set io_max_delay [expr {0.3 * $clock_period}]
set io_min_delay 0

create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Inputs and outputs
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max $io_max_delay -clock core_clock $data_inputs
set_input_delay -min $io_min_delay -clock core_clock $data_inputs
set_output_delay -max $io_max_delay -clock core_clock [all_outputs]
set_output_delay -min $io_min_delay -clock core_clock [all_outputs]

# rst_ni only reaches the asynchronous inputs of the two synchronizer flops,
# which assert at any time and release on the clock inside the block.
set_false_path -from [get_ports rst_ni]
