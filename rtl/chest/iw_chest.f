${IW_ROOT}/rtl/chest/iw_chest_tables_pkg.sv
${IW_ROOT}/rtl/chest/iw_chest_pkg.sv
${IW_ROOT}/rtl/chest/iw_chest_cordic_pipe.sv
${IW_ROOT}/rtl/chest/iw_chest_cordic_iter.sv
${IW_ROOT}/rtl/chest/iw_chest_write.sv
${IW_ROOT}/rtl/chest/iw_chest_meas.sv
${IW_ROOT}/rtl/chest/iw_chest_jobs.sv
${IW_ROOT}/rtl/chest/iw_chest_fir.sv
${IW_ROOT}/rtl/chest/iw_chest_engine.sv
${IW_ROOT}/rtl/chest/iw_chest.sv
