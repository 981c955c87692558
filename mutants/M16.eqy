# M16 against the unmutated lfa_pwr_csr: the extra counter instance the fault generates
# addresses element NUM_COUNTERS of every array, which does not exist. slang reports that
# as an error by default, so the gate is read with the check lowered to let the proof run.
[gold]
read_slang -I @GOLD@/rtl/include @GOLD@/rtl/pkg/lfa_pkg.sv @GOLD@/rtl/pwr_csr/lfa_pwr_csr.sv --top lfa_pwr_csr
prep -top lfa_pwr_csr

[gate]
read_slang -Wno-index-oob -I @GATE@/rtl/include @GATE@/rtl/pkg/lfa_pkg.sv @GATE@/rtl/pwr_csr/lfa_pwr_csr.sv --top lfa_pwr_csr
prep -top lfa_pwr_csr

[strategy simple]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
