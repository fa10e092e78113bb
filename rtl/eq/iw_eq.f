${IW_ROOT}/rtl/eq/iw_eq_recip_pkg.sv
${IW_ROOT}/rtl/eq/iw_eq_recip.sv
${IW_ROOT}/rtl/eq/iw_eq_mmse.sv
${IW_ROOT}/rtl/eq/iw_eq_pilot.sv
${IW_ROOT}/rtl/eq/iw_eq_buffer.sv
${IW_ROOT}/rtl/eq/iw_eq.sv
