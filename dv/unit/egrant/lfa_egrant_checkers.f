+incdir+${LFA_ROOT}/formal
${LFA_ROOT}/formal/lfa_gate_props.sv
${LFA_ROOT}/formal/lfa_gate_stable_props.sv
${LFA_ROOT}/formal/lfa_gate_helper_props.sv
${LFA_ROOT}/formal/lfa_egrant_props.sv
${LFA_ROOT}/formal/lfa_egrant_bind.sv
+define+LFA_TB_EGRANT_UNIT
+define+LFA_TB_ANY_VS_EDGE
