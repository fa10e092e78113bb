[tasks]
v0
v1
v2
v3

[options]
mode bmc
depth 22
timeout 420

[engines]
smtbmc bitwuzla

[script]
v0: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_sync_pkg.sv iw_ram_1p_flat.sv iw_sync_corr.sv iw_sync_corr_miter.sv --top iw_sync_corr_miter -G Victim=0
v1: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_sync_pkg.sv iw_ram_1p_flat.sv iw_sync_corr.sv iw_sync_corr_miter.sv --top iw_sync_corr_miter -G Victim=1
v2: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_sync_pkg.sv iw_ram_1p_flat.sv iw_sync_corr.sv iw_sync_corr_miter.sv --top iw_sync_corr_miter -G Victim=2
v3: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_sync_pkg.sv iw_ram_1p_flat.sv iw_sync_corr.sv iw_sync_corr_miter.sv --top iw_sync_corr_miter -G Victim=3
prep -top iw_sync_corr_miter
memory_map
opt_clean
async2sync
setundef -zero -init

[files]
../../rtl/iw_assert.svh
../iw_formal.svh
../../build/formal/small_sync/iw_pkg.sv
iw_ram_1p_flat.sv
../../rtl/sync/iw_sync_pkg.sv
../../rtl/sync/iw_sync_corr.sv
iw_sync_corr_miter.sv
