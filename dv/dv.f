+incdir+${LFA_ROOT}/dv/tb
${LFA_ROOT}/dv/tb/lfa_tb_if.sv
${LFA_ROOT}/dv/tb/lfa_tb_pkg.sv
${LFA_ROOT}/dv/tb/lfa_tb_top.sv
-f ${LFA_ROOT}/formal/lfa_checkers.f
${LFA_ROOT}/dv/model/lfa_model.c
--top-module lfa_tb_top
--timescale 1ns/1ps
-LDFLAGS -lz
