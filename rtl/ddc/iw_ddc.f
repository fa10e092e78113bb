${IW_ROOT}/rtl/ddc/iw_ddc.sv
