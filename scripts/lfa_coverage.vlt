`verilator_config
// Coverage of the RTL only: the testbench and the bound checkers carry no coverage counters
coverage_off -file "*dv/*"
coverage_off -file "*formal/*"
