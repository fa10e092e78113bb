# reset value of ref_prod_valid_q against the unmutated engine; the register, the job state
# and its decode are left unmatched so that a partition sees the state after reset, and pdr
# runs from one zero initial state shared by both designs
[gold]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/chest/iw_chest_tables_pkg.sv @ROOT@/rtl/chest/iw_chest_pkg.sv @ROOT@/rtl/chest/iw_chest_cordic_iter.sv @ROOT@/rtl/chest/iw_chest_cordic_pipe.sv @ROOT@/rtl/chest/iw_chest_fir.sv @ROOT@/rtl/chest/iw_chest_engine.sv --top iw_chest_engine
prep -top iw_chest_engine
flatten
memory_map
async2sync
setundef -zero -undriven -init

[gate]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/chest/iw_chest_tables_pkg.sv @ROOT@/rtl/chest/iw_chest_pkg.sv @ROOT@/rtl/chest/iw_chest_cordic_iter.sv @ROOT@/rtl/chest/iw_chest_cordic_pipe.sv @ROOT@/rtl/chest/iw_chest_fir.sv @GATE@ --top iw_chest_engine
prep -top iw_chest_engine
flatten
memory_map
async2sync
setundef -zero -undriven -init

[match iw_chest_engine]
gold-nomatch ref_prod_valid_q
gate-nomatch ref_prod_valid_q
gold-nomatch state_q
gate-nomatch state_q
gold-nomatch state_d
gate-nomatch state_d
gold-nomatch ref_run
gate-nomatch ref_run

[strategy pdr]
use sby
xprop off
engine abc pdr
