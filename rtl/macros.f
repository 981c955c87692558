${LFA_ROOT}/rtl/macros/lfa_macro_sp_model.sv
${LFA_ROOT}/rtl/macros/lfa_macro_rf_model.sv
${LFA_ROOT}/rtl/macros/fakeram7_256x256.sv
${LFA_ROOT}/rtl/macros/fakeram7_64x256.sv
${LFA_ROOT}/rtl/macros/fakeram_256x128.sv
${LFA_ROOT}/rtl/macros/fakeram_256x64.sv
${LFA_ROOT}/rtl/macros/fakeram7_256x32.sv
${LFA_ROOT}/rtl/macros/fakeregfile_128x64.sv
${LFA_ROOT}/rtl/macros/fakeregfile_64x64.sv
${LFA_ROOT}/rtl/macros/fakeregfile_32x46.sv
