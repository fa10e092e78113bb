# zero input from any state, 8-bit words: the single-multiplier section is zero after
# 32 clocks as a halfband section (a = 7/8) and after 30 clocks as a bandpass section
# (a = 5/8, a step every other clock), bmc depth 34
[options]
mode bmc
depth 34
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_fe_cmul.sv iw_fe_quantize.sv iw_fe_ap_single.sv iw_fe_decay_single_prove.sv --top iw_fe_decay_single_prove
prep -top iw_fe_decay_single_prove
async2sync

[files]
../../rtl/iw_assert.svh
../../rtl/fe/iw_fe_cmul.sv
../../rtl/fe/iw_fe_quantize.sv
../../rtl/fe/iw_fe_ap_single.sv
iw_fe_decay_single_prove.sv
