[tasks]
gates
reach
core
bound
space
pool

[options]
gates: mode prove
gates: depth 4
reach: mode cover
reach: depth 40
reach: vcd off
core: mode bmc
core: depth 19
bound: mode bmc
bound: depth 26
space: mode prove
space: depth 6
pool: mode prove
pool: depth 6
timeout 600

[engines]
gates: smtbmc yices
reach: smtbmc yices
core: smtbmc yices
space: smtbmc yices
pool: smtbmc yices
bound: smtbmc yices

[script]
read_slang -D LFA_TINY -D SYNTHESIS -D FORMAL -I . --top lfa_egrant lfa_pkg.sv lfa_ram_1r1w.sv lfa_clk_gate_abstract.sv lfa_gate_props.sv lfa_gate_stable_props.sv lfa_gate_helper_props.sv lfa_egrant_account.sv lfa_egrant_cap.sv lfa_egrant_owner.sv lfa_egrant_pacer.sv lfa_egrant_pick.sv lfa_egrant_pool.sv lfa_egrant_queue.sv lfa_egrant_restart.sv lfa_egrant_rr.sv lfa_egrant_vs.sv lfa_egrant.sv lfa_egrant_props.sv lfa_egrant_bind.sv
prep -top lfa_egrant
gates: chformal -assert -remove lfa_egrant/c:* lfa_egrant/c:*p_gate_* %d
reach: chformal -assert -remove
space: chformal -assert -remove lfa_egrant/c:*p_eg_* lfa_egrant/c:*p_eg_space_* lfa_egrant/c:*p_eg_alloc_free_chunk %u lfa_egrant/c:*p_eg_outstanding %u %d lfa_egrant/c:*p_gate_* %u
core: chformal -assert -remove lfa_egrant/c:*p_eg_space_* lfa_egrant/c:*p_eg_pool_* %u lfa_egrant/c:*_pick_bound %u lfa_egrant/c:*p_gate_* %u
bound: chformal -assert -remove lfa_egrant/c:*p_eg_* lfa_egrant/c:*_pick_bound %d lfa_egrant/c:*p_gate_* %u
pool: chformal -assert -remove lfa_egrant/c:*p_eg_* lfa_egrant/c:*p_eg_space_* lfa_egrant/c:*p_eg_pool_* %u lfa_egrant/c:*p_eg_class_pool %u %d lfa_egrant/c:*p_gate_* %u

[files]
../rtl/include/lfa_assert.svh
lfa_formal.svh
../rtl/pkg/lfa_pkg.sv
../rtl/common/lfa_ram_1r1w.sv
lfa_clk_gate_abstract.sv
lfa_gate_props.sv
lfa_gate_stable_props.sv
lfa_gate_helper_props.sv
../rtl/egrant/lfa_egrant_account.sv
../rtl/egrant/lfa_egrant_cap.sv
../rtl/egrant/lfa_egrant_owner.sv
../rtl/egrant/lfa_egrant_pacer.sv
../rtl/egrant/lfa_egrant_pick.sv
../rtl/egrant/lfa_egrant_pool.sv
../rtl/egrant/lfa_egrant_queue.sv
../rtl/egrant/lfa_egrant_restart.sv
../rtl/egrant/lfa_egrant_rr.sv
../rtl/egrant/lfa_egrant_vs.sv
../rtl/egrant/lfa_egrant.sv
lfa_egrant_props.sv
lfa_egrant_bind.sv
