[tasks]
gates
reach
egress
local
core

[options]
gates: mode prove
gates: depth 4
reach: mode cover
reach: depth 10
reach: vcd off
egress: mode prove
core: mode bmc
core: depth 10
egress: depth 6
local: mode prove
local: depth 4
timeout 600

[engines]
gates: smtbmc yices
reach: smtbmc bitwuzla
egress: smtbmc yices
local: smtbmc yices
core: smtbmc bitwuzla

[script]
read_slang -D LFA_TINY -D SYNTHESIS -D FORMAL -I . --top lfa_rob lfa_pkg.sv lfa_rob_pkg.sv lfa_ram_1r1w.sv lfa_ram_sp_abstract.sv lfa_clk_gate_abstract.sv lfa_gate_props.sv lfa_gate_stable_props.sv lfa_gate_helper_props.sv lfa_rob_arb.sv lfa_rob_arrive.sv lfa_rob_cellmem.sv lfa_rob_check.sv lfa_rob_edge.sv lfa_rob_flush.sv lfa_rob_out.sv lfa_rob_release.sv lfa_rob_sweep.sv lfa_rob_table.sv lfa_rob.sv lfa_rob_props.sv lfa_rob_out_props.sv lfa_rob_bind.sv
prep -top lfa_rob
gates: chformal -assert -remove lfa_rob/c:* lfa_rob/c:*p_gate_* %d
reach: chformal -assert -remove
reach: chformal -cover -remove lfa_rob/c:*c_rob_free lfa_rob/c:*c_rob_release_lost %u lfa_rob/c:*c_rob_egress_fifo_full %u lfa_rob/c:*c_rob_out_last %u
egress: chformal -assert -remove lfa_rob/c:*p_rob_* lfa_rob/c:*p_rob_egress_* %d lfa_rob/c:*p_gate_* %u
local: chformal -assert -remove lfa_rob/c:*p_rob_* lfa_rob/c:*p_rob_data_arrived lfa_rob/c:*p_rob_settle_counted %u lfa_rob/c:*p_rob_drop_counted %u lfa_rob/c:*p_rob_lost_not_filling %u %d lfa_rob/c:*p_gate_* %u
core: chformal -assert -remove lfa_rob/c:*p_rob_egress_* lfa_rob/c:*p_rob_release_bound %u lfa_rob/c:*p_rob_data_arrived lfa_rob/c:*p_rob_settle_counted %u lfa_rob/c:*p_rob_drop_counted %u lfa_rob/c:*p_rob_lost_not_filling %u %u lfa_rob/c:*p_gate_* %u

[files]
../rtl/include/lfa_assert.svh
lfa_formal.svh
../rtl/pkg/lfa_pkg.sv
../rtl/rob/lfa_rob_pkg.sv
../rtl/common/lfa_ram_1r1w.sv
lfa_ram_sp_abstract.sv
lfa_clk_gate_abstract.sv
lfa_gate_props.sv
lfa_gate_stable_props.sv
lfa_gate_helper_props.sv
../rtl/rob/lfa_rob_arb.sv
../rtl/rob/lfa_rob_arrive.sv
../rtl/rob/lfa_rob_cellmem.sv
../rtl/rob/lfa_rob_check.sv
../rtl/rob/lfa_rob_edge.sv
../rtl/rob/lfa_rob_flush.sv
../rtl/rob/lfa_rob_out.sv
../rtl/rob/lfa_rob_release.sv
../rtl/rob/lfa_rob_sweep.sv
../rtl/rob/lfa_rob_table.sv
../rtl/rob/lfa_rob.sv
lfa_rob_props.sv
lfa_rob_out_props.sv
lfa_rob_bind.sv
