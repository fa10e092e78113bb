[tasks]
v0
v1
cover

[options]
~cover: mode bmc
~cover: depth 24
cover: mode cover
cover: depth 64
timeout 420

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
v0: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_tables_pkg.sv iw_chest_pkg.sv iw_chest_cordic_iter.sv iw_ram_2p.sv iw_chest_meas.sv iw_chest_meas_miter.sv --top iw_chest_meas_miter -G Victim=0 -G CpSpacing=9 -G MinSymbol=16 -G RestartSpacing=32
v1: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_tables_pkg.sv iw_chest_pkg.sv iw_chest_cordic_iter.sv iw_ram_2p.sv iw_chest_meas.sv iw_chest_meas_miter.sv --top iw_chest_meas_miter -G Victim=1 -G CpSpacing=9 -G MinSymbol=16 -G RestartSpacing=32
cover: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_tables_pkg.sv iw_chest_pkg.sv iw_chest_cordic_iter.sv iw_ram_2p.sv iw_chest_meas.sv iw_chest_meas_miter.sv --top iw_chest_meas_miter -G Victim=0 -G CpSpacing=9 -G MinSymbol=16 -G RestartSpacing=32
prep -top iw_chest_meas_miter
memory_map
opt_clean
async2sync
setundef -zero -init

[files]
../../rtl/iw_assert.svh
../iw_formal.svh
../../build/formal/small_meas/iw_pkg.sv
../../build/formal/small_meas/iw_chest_pkg.sv
../../build/formal/small_meas/iw_chest_tables_pkg.sv
../../rtl/iw_ram_2p.sv
../../rtl/chest/iw_chest_cordic_iter.sv
../../rtl/chest/iw_chest_meas.sv
iw_chest_meas_miter.sv
