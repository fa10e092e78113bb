# zero input from any state, a = 7/8 at 8 bits and three loop guard bits: the serial
# output is zero from clock 30 on and the look-ahead output from clock 20 on, bmc depth 32
[options]
mode bmc
depth 32
timeout 420

[engines]
smtbmc bitwuzla

[script]
read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_fe_cmul.sv iw_fe_guard_mul.sv iw_fe_quantize.sv iw_fe_ap_serial.sv iw_fe_ap_lookahead.sv iw_fe_decay_prove.sv --top iw_fe_decay_prove
prep -top iw_fe_decay_prove
async2sync

[files]
../../rtl/iw_assert.svh
../../rtl/fe/iw_fe_cmul.sv
../../rtl/fe/iw_fe_guard_mul.sv
../../rtl/fe/iw_fe_quantize.sv
../../rtl/fe/iw_fe_ap_serial.sv
../../rtl/fe/iw_fe_ap_lookahead.sv
iw_fe_decay_prove.sv
