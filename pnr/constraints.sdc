# Lydd-FA unit constraints for layout, ASAP7 (times in picoseconds)

set clock_period 3000
set input_max 900
set input_min 50
set output_max 900
set output_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# Every port but the clock, reset included, because inside the chip a unit's reset
# comes from the flop of the reset synchroniser and is timed like any other input
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock core_clk -max $input_max $inputs
set_input_delay -clock core_clk -min $input_min $inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]
