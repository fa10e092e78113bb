`verilator_config

// the package defines the whole block's constants and not every unit uses each one
lint_off -rule UNUSEDPARAM -file "*/rtl/iw_pkg.sv"

// the first stage of the synchronizer feeds the last, which is the asynchronous reset of the units,
// and the rule does not tell the bits of one vector apart
lint_off -rule SYNCASYNCNET -file "*/rtl/iw_rst_sync.sv"

// rounding helpers drop the low bits of their biased sums on purpose
lint_off -rule UNUSEDSIGNAL -file "*/rtl/fft/iw_fft_*.sv" -match "*Bits of function variable are not used*"

// rst_ni also disables the concurrent assertions of the transform
lint_off -rule SYNCASYNCNET -file "*/rtl/fft/*.sv"

// ready and complete of the scheduler are watched by the scheduler proof only
lint_off -rule UNUSEDSIGNAL -file "*/rtl/fft/iw_fft.sv" -match "*Signal is not used: 'ready'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/fft/iw_fft.sv" -match "*Signal is not used: 'complete'*"

// the mixer takes only ok, invert and nco_word of the stage plan
lint_off -rule UNUSEDSIGNAL -file "*/rtl/ddc/iw_ddc_mixer.sv" -match "*'plan_i'*"

// rst_ni also disables the concurrent assertions of the DDC
lint_off -rule SYNCASYNCNET -file "*/rtl/ddc/*.sv"

// the assertion macros sample rst_ni synchronously beside the asynchronous flops
lint_off -rule SYNCASYNCNET -file "*/rtl/sync/iw_sync*.sv"

// rst_ni also disables the concurrent assertions of the equalizer
lint_off -rule SYNCASYNCNET -file "*/rtl/eq/*.sv"

// rst_ni also disables the concurrent assertions of the channel estimator
lint_off -rule SYNCASYNCNET -file "*/rtl/chest/*.sv"

// the generated tables list their own dimensions
lint_off -rule UNUSEDPARAM -file "*/rtl/chest/iw_chest_tables_pkg.sv"

// whole tags and symbol records are registered, and each step reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*/rtl/chest/iw_chest_write.sv" -match "*'bin_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/chest/iw_chest_write.sv" -match "*'info_now'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/chest/iw_chest_meas.sv" -match "*'cur_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/chest/iw_chest_meas.sv" -match "*'start_prev'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/chest/iw_chest_meas.sv" -match "*'rsearch_prev'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/chest/iw_chest_meas.sv" -match "*'done_prev'*"

// port A of a two-port macro only writes, so its read data stays open
lint_off -rule PINMISSING -file "*/rtl/iw_sram_2p.sv" -match "*'A_DOUT'*"

// rst_ni also disables the concurrent assertions of the front end
lint_off -rule SYNCASYNCNET -file "*/rtl/fe/iw_fe*.sv"
