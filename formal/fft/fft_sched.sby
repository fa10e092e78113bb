[tasks]
bmc4 bmc len4
bmc8 bmc len8
cover4 len4

[options]
bmc4: mode bmc
bmc4: depth 40
bmc8: mode bmc
bmc8: depth 48
cover4: mode cover
cover4: depth 24
timeout 300

[engines]
bmc: abc bmc3
cover4: smtbmc yices

[script]
len4: read_slang -G FftLen=4 -DIW_FORMAL -DIW_NO_ASSERT -I rtl rtl/iw_pkg.sv rtl/iw_fft_sched.sv iw_fft_sched_check.sv iw_fft_sched_prove.sv --top iw_fft_sched_prove
len8: read_slang -G FftLen=8 -DIW_FORMAL -DIW_NO_ASSERT -I rtl rtl/iw_pkg.sv rtl/iw_fft_sched.sv iw_fft_sched_check.sv iw_fft_sched_prove.sv --top iw_fft_sched_prove
prep -top iw_fft_sched_prove
async2sync

[files]
rtl/iw_pkg.sv ../../rtl/iw_pkg.sv
rtl/iw_assert.svh ../../rtl/iw_assert.svh
rtl/iw_fft_sched.sv ../../rtl/fft/iw_fft_sched.sv
iw_fft_sched_check.sv ../../formal/fft/iw_fft_sched_check.sv
iw_fft_sched_prove.sv ../../formal/fft/iw_fft_sched_prove.sv
