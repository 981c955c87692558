+incdir+${LFA_ROOT}/formal
${LFA_ROOT}/formal/lfa_gate_props.sv
${LFA_ROOT}/formal/lfa_gate_stable_props.sv
${LFA_ROOT}/formal/lfa_gate_helper_props.sv
${LFA_ROOT}/formal/lfa_rob_props.sv
${LFA_ROOT}/formal/lfa_rob_out_props.sv
${LFA_ROOT}/formal/lfa_rob_bind.sv
+define+LFA_TB_ROB_UNIT
