# stage-2 choice applied to an invalid or failed first step; second_q is left unmatched so that
# the partition reaches plan_o, and pdr runs from one zero initial state shared by both designs
[gold]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/fe/iw_fe_coef_pkg.sv @ROOT@/rtl/fe/iw_fe_planner.sv --top iw_fe_planner
prep -top iw_fe_planner
flatten
async2sync
setundef -zero -undriven -init

[gate]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/fe/iw_fe_coef_pkg.sv @GATE@ --top iw_fe_planner
prep -top iw_fe_planner
flatten
async2sync
setundef -zero -undriven -init

[match iw_fe_planner]
gold-nomatch second_q
gate-nomatch second_q

[strategy pdr]
use sby
xprop off
engine abc pdr
