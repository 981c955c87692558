# Netlist of the small build for the Verilator testbench, run as yosys -c

yosys -import

# Combinational cells are replaced by their Liberty functions, which make gate-sim first
# proves equal to the PDK models. Verilator had run for over an hour on the netlist with
# the PDK model of every cell. Flops, latches, clock gates and macros stay instances and
# are simulated with the PDK models and the project's macro models.
foreach group $::env(GATE_COMBINATIONAL) {
  read_liberty $::env(GATE_LIBRARY)/$group
}
read_liberty -lib $::env(GATE_LIBRARY)/$::env(GATE_SEQUENTIAL)
foreach macro $::env(GATE_MACROS) {
  read_verilog -sv -lib $macro
}

read_verilog $::env(GATE_NETLIST)
hierarchy -check -top lfa_top
flatten
opt_clean -purge
tee -o $::env(GATE_FLAT).stat stat
write_verilog -noattr $::env(GATE_FLAT)
