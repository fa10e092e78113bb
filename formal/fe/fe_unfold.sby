# look-ahead section against the serial form of the same quantized recursion,
# a = 7/8 at 8 bits and one loop guard bit, from any common state, unbounded by
# 2-induction (bmc: 24 clocks)
[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 24
timeout 420

[engines]
smtbmc yices

[script]
read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_fe_cmul.sv iw_fe_guard_mul.sv iw_fe_quantize.sv iw_fe_ap_lookahead.sv iw_fe_unfold_prove.sv --top iw_fe_unfold_prove
prep -top iw_fe_unfold_prove
async2sync

[files]
../../rtl/iw_assert.svh
../../rtl/fe/iw_fe_cmul.sv
../../rtl/fe/iw_fe_guard_mul.sv
../../rtl/fe/iw_fe_quantize.sv
../../rtl/fe/iw_fe_ap_lookahead.sv
iw_fe_unfold_prove.sv
