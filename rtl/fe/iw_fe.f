${IW_ROOT}/rtl/fe/iw_fe_coef_pkg.sv
${IW_ROOT}/rtl/fe/iw_fe_cmul.sv
${IW_ROOT}/rtl/fe/iw_fe_guard_mul.sv
${IW_ROOT}/rtl/fe/iw_fe_quantize.sv
${IW_ROOT}/rtl/fe/iw_fe_ap_serial.sv
${IW_ROOT}/rtl/fe/iw_fe_ap_lookahead.sv
${IW_ROOT}/rtl/fe/iw_fe_ap_single.sv
${IW_ROOT}/rtl/fe/iw_fe_stage1.sv
${IW_ROOT}/rtl/fe/iw_fe_stage2.sv
${IW_ROOT}/rtl/fe/iw_fe_planner.sv
${IW_ROOT}/rtl/fe/iw_fe.sv
