# look-ahead section against the original serial allpass with non-rounding widths,
# a = 5/8, one loop guard bit, inputs scaled by 2^12, 2 clocks (4 samples) from reset,
# bmc depth 7
[options]
mode bmc
depth 7
timeout 420

[engines]
smtbmc bitwuzla

[script]
read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_fe_cmul.sv iw_fe_guard_mul.sv iw_fe_quantize.sv iw_fe_ap_lookahead.sv iw_fe_exact_prove.sv --top iw_fe_exact_prove
prep -top iw_fe_exact_prove
async2sync

[files]
../../rtl/iw_assert.svh
../../rtl/fe/iw_fe_cmul.sv
../../rtl/fe/iw_fe_guard_mul.sv
../../rtl/fe/iw_fe_quantize.sv
../../rtl/fe/iw_fe_ap_lookahead.sv
iw_fe_exact_prove.sv
