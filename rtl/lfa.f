+incdir+${LFA_ROOT}/rtl/include
${LFA_ROOT}/rtl/pkg/lfa_pkg.sv
${LFA_ROOT}/rtl/lrx/lfa_lrx_pkg.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx_pkg.sv
${LFA_ROOT}/rtl/rob/lfa_rob_pkg.sv
${LFA_ROOT}/rtl/common/lfa_clk_gate.sv
${LFA_ROOT}/rtl/common/lfa_ram_1r1w.sv
${LFA_ROOT}/rtl/common/lfa_ram_sp.sv
${LFA_ROOT}/rtl/common/lfa_rst_sync.sv
${LFA_ROOT}/rtl/seg/lfa_seg.sv
${LFA_ROOT}/rtl/ibuf/lfa_ibuf.sv
${LFA_ROOT}/rtl/ibuf/lfa_ibuf_free.sv
${LFA_ROOT}/rtl/ibuf/lfa_ibuf_voq.sv
${LFA_ROOT}/rtl/ibuf/lfa_ibuf_admit.sv
${LFA_ROOT}/rtl/icred/lfa_icred_pkg.sv
${LFA_ROOT}/rtl/icred/lfa_icred.sv
${LFA_ROOT}/rtl/icred/lfa_icred_fifo.sv
${LFA_ROOT}/rtl/icred/lfa_icred_rr.sv
${LFA_ROOT}/rtl/icred/lfa_icred_sched.sv
${LFA_ROOT}/rtl/icred/lfa_icred_commit.sv
${LFA_ROOT}/rtl/icred/lfa_icred_dest.sv
${LFA_ROOT}/rtl/icred/lfa_icred_enq.sv
${LFA_ROOT}/rtl/icred/lfa_icred_grant.sv
${LFA_ROOT}/rtl/icred/lfa_icred_pick.sv
${LFA_ROOT}/rtl/icred/lfa_icred_report.sv
${LFA_ROOT}/rtl/icred/lfa_icred_table.sv
${LFA_ROOT}/rtl/icred/lfa_icred_walk.sv
${LFA_ROOT}/rtl/icred/lfa_icred_arb.sv
${LFA_ROOT}/rtl/icred/lfa_icred_flags.sv
${LFA_ROOT}/rtl/icred/lfa_icred_vs.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx_dispatch.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx_frame.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx_link.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx_link_state.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx_park.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx_queue.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx_stream.sv
${LFA_ROOT}/rtl/lrx/lfa_lrx.sv
${LFA_ROOT}/rtl/lrx/lfa_lrx_arb.sv
${LFA_ROOT}/rtl/lrx/lfa_lrx_ctrl.sv
${LFA_ROOT}/rtl/lrx/lfa_lrx_fifo.sv
${LFA_ROOT}/rtl/lrx/lfa_lrx_frame.sv
${LFA_ROOT}/rtl/lrx/lfa_lrx_link.sv
${LFA_ROOT}/rtl/lrx/lfa_lrx_stream.sv
${LFA_ROOT}/rtl/rob/lfa_rob.sv
${LFA_ROOT}/rtl/rob/lfa_rob_arb.sv
${LFA_ROOT}/rtl/rob/lfa_rob_arrive.sv
${LFA_ROOT}/rtl/rob/lfa_rob_cellmem.sv
${LFA_ROOT}/rtl/rob/lfa_rob_check.sv
${LFA_ROOT}/rtl/rob/lfa_rob_edge.sv
${LFA_ROOT}/rtl/rob/lfa_rob_flush.sv
${LFA_ROOT}/rtl/rob/lfa_rob_out.sv
${LFA_ROOT}/rtl/rob/lfa_rob_release.sv
${LFA_ROOT}/rtl/rob/lfa_rob_sweep.sv
${LFA_ROOT}/rtl/rob/lfa_rob_table.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_account.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_cap.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_pacer.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_pick.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_pool.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_queue.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_owner.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_restart.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_rr.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant_vs.sv
${LFA_ROOT}/rtl/pwr_csr/lfa_pwr_cnt.sv
${LFA_ROOT}/rtl/pwr_csr/lfa_pwr_load.sv
${LFA_ROOT}/rtl/pwr_csr/lfa_pwr_park.sv
${LFA_ROOT}/rtl/pwr_csr/lfa_pwr_csr.sv
${LFA_ROOT}/rtl/top/lfa_top.sv
