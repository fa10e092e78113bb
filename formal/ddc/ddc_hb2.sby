[tasks]
v0
v1
v2
v3

[options]
mode bmc
depth 96
timeout 420

[engines]
smtbmc bitwuzla

[script]
v0: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ddc_coef_pkg.sv iw_ddc_pkg.sv iw_ddc_hb2.sv iw_ddc_hb2_miter.sv --top iw_ddc_hb2_miter -G Victim=0
v1: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ddc_coef_pkg.sv iw_ddc_pkg.sv iw_ddc_hb2.sv iw_ddc_hb2_miter.sv --top iw_ddc_hb2_miter -G Victim=1
v2: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ddc_coef_pkg.sv iw_ddc_pkg.sv iw_ddc_hb2.sv iw_ddc_hb2_miter.sv --top iw_ddc_hb2_miter -G Victim=2
v3: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ddc_coef_pkg.sv iw_ddc_pkg.sv iw_ddc_hb2.sv iw_ddc_hb2_miter.sv --top iw_ddc_hb2_miter -G Victim=3
prep -top iw_ddc_hb2_miter
memory_map
opt_clean
async2sync
setundef -zero -init

[files]
../../rtl/iw_assert.svh
../iw_formal.svh
../../rtl/iw_pkg.sv
../../rtl/ddc/iw_ddc_coef_pkg.sv
../../rtl/ddc/iw_ddc_pkg.sv
../../rtl/ddc/iw_ddc_hb2.sv
iw_ddc_hb2_miter.sv
