${IW_ROOT}/rtl/eq/iw_eq.sv
