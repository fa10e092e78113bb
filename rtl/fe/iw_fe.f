${IW_ROOT}/rtl/fe/iw_fe.sv
