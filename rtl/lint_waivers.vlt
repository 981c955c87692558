`verilator_config
// Macro simulation models keep the PDK port names, which break the _i/_o rule
lint_off -rule DECLFILENAME -file "*/rtl/macros/*"
// The synchronised reset drives the flops' asynchronous resets and the assertions'
// disable conditions, which Verilator counts as a synchronous use of the same net
lint_off -rule SYNCASYNCNET -file "*/rtl/common/lfa_rst_sync.sv"
