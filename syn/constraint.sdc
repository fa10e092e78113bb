current_design $::env(DESIGN_NAME)

# 76.8 MHz
set clk_period 13.02
set clk_port [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

# neighbours are registered, with 30 percent of the cycle outside the block
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 0.50 -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min -0.30 -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# At the top rst_ni is asynchronous and reaches only the reset synchronizer, whose flops re-time its
# release. A unit's rst_ni is that synchronized reset and stays timed.
if {$::env(DESIGN_NAME) == "iw_ofdm_rx"} {
  set_false_path -from [get_ports rst_ni]
}
