# carrier of the odd input, two ahead of the even one against two behind, on two-bit carriers
[gold]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/ddc/iw_ddc_coef_pkg.sv @ROOT@/rtl/ddc/iw_ddc_pkg.sv @ROOT@/rtl/ddc/iw_ddc_hb2.sv --top iw_ddc_hb2
prep -top iw_ddc_hb2
flatten
async2sync
setundef -zero -undriven -init

[gate]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/ddc/iw_ddc_coef_pkg.sv @ROOT@/rtl/ddc/iw_ddc_pkg.sv @GATE@ --top iw_ddc_hb2
prep -top iw_ddc_hb2
flatten
async2sync
setundef -zero -undriven -init

[strategy sat]
use sat
depth 2
