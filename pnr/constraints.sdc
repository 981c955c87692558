# Lydd-FA unit constraints for layout, ASAP7 (times in picoseconds)

set clock_period 3000
set input_max 900
set input_min 50
set output_max 900
set output_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# Port delays are taken from the clock pin of one register of the unit (reference pin),
# not from the clock port. The registers of the neighbouring units hang on the same
# clock tree, so their launch and capture edges come with the insertion delay of that
# tree. Taken from the port instead, every input lost the whole insertion delay in hold
# once the tree was built (370 ps at WC in lfa_icred), which no real path has. Before the
# clock tree the reference pin sees the ideal edge, as the port does.
set register_clocks [dict create]
foreach pin [all_registers -edge_triggered -clock_pins] {
  dict set register_clocks [get_full_name $pin] 1
}
set reference_pin ""
foreach pin [get_pins -of_objects [get_nets clk_i]] {
  if { [dict exists $register_clocks [get_full_name $pin]] } {
    set reference_pin $pin
    break
  }
}
if { $reference_pin == "" } {
  error "constraints: no register takes clk_i directly"
}

# Every port but the clock, reset included, because inside the chip a unit's reset
# comes from the flop of the reset synchroniser and is timed like any other input
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock core_clk -reference_pin $reference_pin -max $input_max $inputs
set_input_delay -clock core_clk -reference_pin $reference_pin -min $input_min $inputs
set_output_delay -clock core_clk -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock core_clk -reference_pin $reference_pin -min $output_min [all_outputs]
