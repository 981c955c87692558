# Lydd-FA timing constraints, ASAP7 (times in picoseconds)

set clock_period 3000
set input_max 900
set input_min 50
set output_max 900
set output_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock core_clk -max $input_max $data_inputs
set_input_delay -clock core_clk -min $input_min $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# rst_ni asserts asynchronously and is released through lfa_rst_sync, so the port
# itself has no timed path to any register
set_false_path -from [get_ports rst_ni]
