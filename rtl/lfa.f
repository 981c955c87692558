+incdir+${LFA_ROOT}/rtl/include
${LFA_ROOT}/rtl/pkg/lfa_pkg.sv
${LFA_ROOT}/rtl/common/lfa_ram_sp.sv
${LFA_ROOT}/rtl/common/lfa_ram_1r1w.sv
${LFA_ROOT}/rtl/common/lfa_clk_gate.sv
${LFA_ROOT}/rtl/common/lfa_rst_sync.sv
${LFA_ROOT}/rtl/seg/lfa_seg.sv
${LFA_ROOT}/rtl/ibuf/lfa_ibuf.sv
${LFA_ROOT}/rtl/icred/lfa_icred.sv
${LFA_ROOT}/rtl/ltx/lfa_ltx.sv
${LFA_ROOT}/rtl/lrx/lfa_lrx.sv
${LFA_ROOT}/rtl/rob/lfa_rob.sv
${LFA_ROOT}/rtl/egrant/lfa_egrant.sv
${LFA_ROOT}/rtl/pwr_csr/lfa_pwr_csr.sv
${LFA_ROOT}/rtl/top/lfa_top.sv
