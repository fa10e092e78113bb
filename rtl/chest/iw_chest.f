${IW_ROOT}/rtl/chest/iw_chest.sv
