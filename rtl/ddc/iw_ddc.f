${IW_ROOT}/rtl/ddc/iw_ddc_coef_pkg.sv
${IW_ROOT}/rtl/ddc/iw_ddc_pkg.sv
${IW_ROOT}/rtl/ddc/iw_ddc_mixer.sv
${IW_ROOT}/rtl/ddc/iw_ddc_hb1.sv
${IW_ROOT}/rtl/ddc/iw_ddc_hb2.sv
${IW_ROOT}/rtl/ddc/iw_ddc.sv
