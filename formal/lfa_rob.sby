[tasks]
egress
core

[options]
egress: mode prove
core: mode bmc
core: depth 11
timeout 600

[engines]
egress: abc pdr
core: smtbmc bitwuzla

[script]
read_slang -D LFA_TINY -D SYNTHESIS -D FORMAL -I . --top lfa_rob lfa_pkg.sv lfa_rob_pkg.sv lfa_ram_1r1w_abstract.sv lfa_ram_sp_abstract.sv lfa_clk_gate_abstract.sv lfa_rob_arb.sv lfa_rob_arrive.sv lfa_rob_cellmem.sv lfa_rob_check.sv lfa_rob_edge.sv lfa_rob_flush.sv lfa_rob_out.sv lfa_rob_release.sv lfa_rob_sweep.sv lfa_rob.sv lfa_rob_props.sv lfa_rob_bind.sv
prep -top lfa_rob
egress: chformal -assert -remove lfa_rob/c:*p_rob_* lfa_rob/c:*p_rob_egress_* %d
core: chformal -assert -remove lfa_rob/c:*p_rob_egress_* lfa_rob/c:*p_rob_release_bound %u

[files]
../rtl/include/lfa_assert.svh
lfa_formal.svh
../rtl/pkg/lfa_pkg.sv
../rtl/rob/lfa_rob_pkg.sv
lfa_ram_1r1w_abstract.sv
lfa_ram_sp_abstract.sv
lfa_clk_gate_abstract.sv
../rtl/rob/lfa_rob_arb.sv
../rtl/rob/lfa_rob_arrive.sv
../rtl/rob/lfa_rob_cellmem.sv
../rtl/rob/lfa_rob_check.sv
../rtl/rob/lfa_rob_edge.sv
../rtl/rob/lfa_rob_flush.sv
../rtl/rob/lfa_rob_out.sv
../rtl/rob/lfa_rob_release.sv
../rtl/rob/lfa_rob_sweep.sv
../rtl/rob/lfa_rob.sv
lfa_rob_props.sv
lfa_rob_bind.sv
