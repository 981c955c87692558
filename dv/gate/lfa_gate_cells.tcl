# Liberty function of each combinational cell against its PDK Verilog model, run as yosys -c

yosys -import

# Models without specify blocks and primitives, which Yosys does not read
foreach model [glob $::env(GATE_MODELS)/*.v] {
  read_verilog -noblackbox $model
}
yosys proc
design -stash model

foreach group $::env(GATE_COMBINATIONAL) {
  read_liberty $::env(GATE_LIBRARY)/$group
}
tee -q -o $::env(GATE_MODELS)/cells.txt ls
set listing [split [read [open $::env(GATE_MODELS)/cells.txt]] "\n"]
set cells [lsearch -all -inline -regexp $listing {_ASAP7_75t_R$}]
design -stash function
if {[llength $cells] == 0} {
  error "gate-cells: no cell read from the Liberty files"
}

# A cell that differs stops the run at its name
foreach cell $cells {
  set cell [string trim $cell]
  log "cell: $cell"
  design -reset
  design -copy-from model -as gold $cell
  design -copy-from function -as gate $cell
  miter -equiv -flatten -make_assert gold gate miter
  hierarchy -top miter
  sat -verify -prove-asserts miter
}
log "cells: [llength $cells] combinational cells match their PDK models"
