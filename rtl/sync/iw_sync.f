${IW_ROOT}/rtl/sync/iw_sync_pkg.sv
${IW_ROOT}/rtl/sync/iw_sync_tables_pkg.sv
${IW_ROOT}/rtl/sync/iw_sync_corr.sv
${IW_ROOT}/rtl/sync/iw_sync_vector.sv
${IW_ROOT}/rtl/sync/iw_sync_framer.sv
${IW_ROOT}/rtl/sync/iw_sync_derot.sv
${IW_ROOT}/rtl/sync/iw_sync_rsearch.sv
${IW_ROOT}/rtl/sync/iw_sync_loops.sv
${IW_ROOT}/rtl/sync/iw_sync.sv
