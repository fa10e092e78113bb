# single-multiplier section against the serial section of the same coefficient,
# as a bandpass section (a = 7/8, a step every other clock) and as a halfband
# section (a = 5/8, a step every clock), 8-bit words, free input, bmc depth 9 from reset
[options]
mode bmc
depth 9
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_fe_cmul.sv iw_fe_quantize.sv iw_fe_ap_serial.sv iw_fe_ap_single.sv iw_fe_single_prove.sv --top iw_fe_single_prove
prep -top iw_fe_single_prove
async2sync

[files]
../../rtl/iw_assert.svh
../../rtl/fe/iw_fe_cmul.sv
../../rtl/fe/iw_fe_quantize.sv
../../rtl/fe/iw_fe_ap_serial.sv
../../rtl/fe/iw_fe_ap_single.sv
iw_fe_single_prove.sv
