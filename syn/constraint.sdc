current_design $::env(DESIGN_NAME)

# 76.8 MHz
set clk_period 13.02
set clk_port [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

# Every port but the clock gets a maximum and a minimum delay, at the top and in a unit laid
# out alone, where all_inputs and all_outputs are the unit's own ports.
#
# Maximum: the neighbour is assumed to spend 30 percent of the cycle on its side of the port. A
# path between two units is timed whole in make synth, which is where the split is checked.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]

# Minimum: outputs change no earlier than 0.30 ns after the edge, which with the hold uncertainty
# covers the hold time of the sg13g2 flops (0.31 ns at most, slow corner). Inputs rely on that
# and on nothing more, so a unit's inputs and the sibling outputs that drive them agree. Hold at
# an SRAM macro input (up to 0.64 ns) stays inside the unit that owns the macro.
set_input_delay -min 0.30 -clock clk $data_inputs
set_output_delay -min -0.30 -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# At the top rst_ni is asynchronous and reaches only the reset synchronizer, whose flops re-time its
# release. A unit's rst_ni is that synchronized reset and stays timed.
if {$::env(DESIGN_NAME) == "iw_ofdm_rx"} {
  set_false_path -from [get_ports rst_ni]
}
