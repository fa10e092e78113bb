${IW_ROOT}/rtl/csr/iw_csr_counter.sv
${IW_ROOT}/rtl/csr/iw_csr_carrier.sv
${IW_ROOT}/rtl/csr/iw_csr.sv
