[tasks]
v0
v1
v2
v3
cover

[options]
~cover: mode bmc
~cover: depth 40
cover: mode cover
cover: depth 40
timeout 420

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
v0: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ddc_coef_pkg.sv iw_ddc_pkg.sv iw_ddc_mixer.sv iw_ddc_hb1.sv iw_ddc_hb2.sv iw_ddc.sv iw_ddc_miter.sv --top iw_ddc_miter -G Victim=0
v1: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ddc_coef_pkg.sv iw_ddc_pkg.sv iw_ddc_mixer.sv iw_ddc_hb1.sv iw_ddc_hb2.sv iw_ddc.sv iw_ddc_miter.sv --top iw_ddc_miter -G Victim=1
v2: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ddc_coef_pkg.sv iw_ddc_pkg.sv iw_ddc_mixer.sv iw_ddc_hb1.sv iw_ddc_hb2.sv iw_ddc.sv iw_ddc_miter.sv --top iw_ddc_miter -G Victim=2
v3: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ddc_coef_pkg.sv iw_ddc_pkg.sv iw_ddc_mixer.sv iw_ddc_hb1.sv iw_ddc_hb2.sv iw_ddc.sv iw_ddc_miter.sv --top iw_ddc_miter -G Victim=3
cover: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ddc_coef_pkg.sv iw_ddc_pkg.sv iw_ddc_mixer.sv iw_ddc_hb1.sv iw_ddc_hb2.sv iw_ddc.sv iw_ddc_miter.sv --top iw_ddc_miter -G Victim=0
prep -top iw_ddc_miter
memory_map
opt_clean
async2sync
setundef -zero -init

[files]
../../rtl/iw_assert.svh
../iw_formal.svh
../../build/formal/small_ddc/iw_pkg.sv
../../build/formal/small_ddc/iw_ddc_coef_pkg.sv
../../build/formal/small_ddc/iw_ddc_pkg.sv
../../rtl/ddc/iw_ddc_mixer.sv
../../rtl/ddc/iw_ddc_hb1.sv
../../rtl/ddc/iw_ddc_hb2.sv
../../rtl/ddc/iw_ddc.sv
iw_ddc_miter.sv
