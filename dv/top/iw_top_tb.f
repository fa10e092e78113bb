-f ${IW_ROOT}/rtl/iw_ofdm_rx.f
${IW_ROOT}/dv/csr/iw_regs_pkg.sv
${IW_ROOT}/dv/top/iw_axis_check.sv
${IW_ROOT}/dv/top/iw_top_tb.sv
