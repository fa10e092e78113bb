${IW_ROOT}/rtl/csr/iw_csr.sv
