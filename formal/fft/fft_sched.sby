[tasks]
bmc2 bmc len2
bmc4 bmc len4
cover2 len2

[options]
bmc2: mode bmc
bmc2: depth 32
bmc4: mode bmc
bmc4: depth 28
cover2: mode cover
cover2: depth 24
timeout 420

[engines]
bmc: abc bmc3
cover2: smtbmc yices

[script]
len2: read_slang -G FftLen=2 -DIW_FORMAL -DIW_NO_ASSERT -I rtl rtl/iw_pkg.sv rtl/iw_fft_sched.sv iw_fft_sched_check.sv iw_fft_sched_prove.sv --top iw_fft_sched_prove
len4: read_slang -G FftLen=4 -DIW_FORMAL -DIW_NO_ASSERT -I rtl rtl/iw_pkg.sv rtl/iw_fft_sched.sv iw_fft_sched_check.sv iw_fft_sched_prove.sv --top iw_fft_sched_prove
prep -top iw_fft_sched_prove
async2sync

[files]
rtl/iw_pkg.sv ../../rtl/iw_pkg.sv
rtl/iw_assert.svh ../../rtl/iw_assert.svh
rtl/iw_fft_sched.sv ../../rtl/fft/iw_fft_sched.sv
iw_fft_sched_check.sv ../../formal/fft/iw_fft_sched_check.sv
iw_fft_sched_prove.sv ../../formal/fft/iw_fft_sched_prove.sv
