# output queue write pointer stepped by two forward against two back, on a two-bit pointer; the
# RAM wrapper is left a black box on both sides, because the fault does not reach it
[gold]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/iw_sram_pkg.sv @ROOT@/rtl/iw_ram_1p.sv @ROOT@/rtl/eq/iw_eq_pilot.sv @ROOT@/rtl/eq/iw_eq_buffer.sv --top iw_eq_buffer
hierarchy -top iw_eq_buffer
blackbox iw_ram_1p*
prep -top iw_eq_buffer
async2sync
setundef -zero -undriven -init

[gate]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/iw_sram_pkg.sv @ROOT@/rtl/iw_ram_1p.sv @ROOT@/rtl/eq/iw_eq_pilot.sv @GATE@ --top iw_eq_buffer
hierarchy -top iw_eq_buffer
blackbox iw_ram_1p*
prep -top iw_eq_buffer
async2sync
setundef -zero -undriven -init

[strategy sat]
use sat
depth 2
