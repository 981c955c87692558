`verilator_config

// Both adapters share one build of the netlist
hier_block -module "lfa_top"
