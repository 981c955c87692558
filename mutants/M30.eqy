# M30 against the unmutated lfa_ltx_dispatch: the extra loop pass reads read stream
# RD_STREAMS, which does not exist and reads as zero, so no link is marked done by it.
[gold]
read_slang -I @GOLD@/rtl/include @GOLD@/rtl/pkg/lfa_pkg.sv @GOLD@/rtl/ltx/lfa_ltx_pkg.sv @GOLD@/rtl/ltx/lfa_ltx_dispatch.sv --top lfa_ltx_dispatch
prep -top lfa_ltx_dispatch

[gate]
read_slang -I @GATE@/rtl/include @GATE@/rtl/pkg/lfa_pkg.sv @GATE@/rtl/ltx/lfa_ltx_pkg.sv @GATE@/rtl/ltx/lfa_ltx_dispatch.sv --top lfa_ltx_dispatch
prep -top lfa_ltx_dispatch

[strategy simple]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
