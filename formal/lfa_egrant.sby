[tasks]
core

[options]
core: mode bmc
core: depth 20
timeout 300

[engines]
core: smtbmc yices

[script]
read_slang -D LFA_TINY -D SYNTHESIS -D FORMAL -I . --top lfa_egrant lfa_pkg.sv lfa_ram_1r1w.sv lfa_clk_gate_abstract.sv lfa_egrant_account.sv lfa_egrant_cap.sv lfa_egrant_owner.sv lfa_egrant_pacer.sv lfa_egrant_pool.sv lfa_egrant_queue.sv lfa_egrant_restart.sv lfa_egrant_rr.sv lfa_egrant_vs.sv lfa_egrant.sv lfa_egrant_props.sv lfa_egrant_bind.sv
prep -top lfa_egrant

[files]
../rtl/include/lfa_assert.svh
lfa_formal.svh
../rtl/pkg/lfa_pkg.sv
../rtl/common/lfa_ram_1r1w.sv
lfa_clk_gate_abstract.sv
../rtl/egrant/lfa_egrant_account.sv
../rtl/egrant/lfa_egrant_cap.sv
../rtl/egrant/lfa_egrant_owner.sv
../rtl/egrant/lfa_egrant_pacer.sv
../rtl/egrant/lfa_egrant_pool.sv
../rtl/egrant/lfa_egrant_queue.sv
../rtl/egrant/lfa_egrant_restart.sv
../rtl/egrant/lfa_egrant_rr.sv
../rtl/egrant/lfa_egrant_vs.sv
../rtl/egrant/lfa_egrant.sv
lfa_egrant_props.sv
lfa_egrant_bind.sv
