[tasks]
bmc8 bmc len8
bmc16 bmc
cover8 len8

[options]
bmc8: mode bmc
bmc8: depth 64
bmc16: mode bmc
bmc16: depth 80
cover8: mode cover
cover8: depth 40

[engines]
smtbmc yices

[script]
len8: read_slang -G FftLen=8 -DIW_FORMAL -DIW_NO_ASSERT -I rtl rtl/iw_pkg.sv rtl/iw_fft_sched.sv iw_fft_sched_check.sv iw_fft_sched_prove.sv --top iw_fft_sched_prove
~len8: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I rtl rtl/iw_pkg.sv rtl/iw_fft_sched.sv iw_fft_sched_check.sv iw_fft_sched_prove.sv --top iw_fft_sched_prove
prep -top iw_fft_sched_prove
async2sync

[files]
rtl/iw_pkg.sv ../../rtl/iw_pkg.sv
rtl/iw_assert.svh ../../rtl/iw_assert.svh
rtl/iw_fft_sched.sv ../../rtl/fft/iw_fft_sched.sv
iw_fft_sched_check.sv ../../formal/fft/iw_fft_sched_check.sv
iw_fft_sched_prove.sv ../../formal/fft/iw_fft_sched_prove.sv
