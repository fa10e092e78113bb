# saturation bound of the correlator's input narrowing cast to fifteen bits against seventeen; the
# bound fits both, and the RAM wrappers are left black boxes on both sides, because the fault does
# not reach them
[gold]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/iw_sram_pkg.sv @ROOT@/rtl/iw_ram_1p.sv @ROOT@/rtl/sync/iw_sync_pkg.sv @ROOT@/rtl/sync/iw_sync_corr.sv --top iw_sync_corr
hierarchy -top iw_sync_corr
blackbox iw_ram_1p*
prep -top iw_sync_corr
async2sync
setundef -zero -undriven -init

[gate]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/iw_sram_pkg.sv @ROOT@/rtl/iw_ram_1p.sv @ROOT@/rtl/sync/iw_sync_pkg.sv @GATE@ --top iw_sync_corr
hierarchy -top iw_sync_corr
blackbox iw_ram_1p*
prep -top iw_sync_corr
async2sync
setundef -zero -undriven -init

[strategy sat]
use sat
depth 2
