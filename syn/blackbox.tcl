# The top's own logic of the bottom-up make synth, with every unit a black box. The unit netlists
# are synthesized with their default parameters, so each unit instance is compared with a default
# one, elaborated here from the same sources.
set wrapper $::env(RESULTS_DIR)/iw_unit_defaults.sv
set handle [open $wrapper w]
puts $handle "module iw_unit_defaults;"
foreach unit $::env(IW_UNITS) {
  puts $handle "  iw_$unit u_$unit ();"
}
puts $handle "endmodule"
close $handle

set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top iw_unit_defaults {*}$::env(VERILOG_DEFINES)]
foreach dir $::env(VERILOG_INCLUDE_DIRS) {
  lappend slang_args -I$dir
}
foreach module [concat [get_liberty_cell_names] $::env(SYNTH_BLACKBOXES)] {
  lappend slang_args --blackboxed-module $module
}
read_slang {*}$slang_args {*}$::env(VERILOG_FILES) $wrapper
select iw_ofdm_rx iw_unit_defaults
write_json -selected $::env(RESULTS_DIR)/unit_params.json
select -clear
delete iw_unit_defaults

if {[catch {exec python3 $::env(IW_ROOT)/syn/units.py params $::env(RESULTS_DIR)/unit_params.json} \
    output]} {
  puts $output
  error "unit instances differ from the unit netlists"
}
puts $output
