`verilator_config

// the package defines the whole block's constants and not every unit uses each one
lint_off -rule UNUSEDPARAM -file "*/rtl/iw_pkg.sv"
