`verilator_config
// Macro simulation models keep the PDK port names, which break the _i/_o rule
lint_off -rule DECLFILENAME -file "*/rtl/macros/*"
