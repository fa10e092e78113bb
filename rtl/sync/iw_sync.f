${IW_ROOT}/rtl/sync/iw_sync.sv
