[tasks]
v0
v1
cover

[options]
~cover: mode bmc
~cover: depth 20
cover: mode cover
cover: depth 20
timeout 420

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
v0: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_tables_pkg.sv iw_chest_pkg.sv iw_chest_cordic_pipe.sv iw_chest_fir.sv iw_chest_engine.sv iw_chest_engine_miter.sv --top iw_chest_engine_miter -G Victim=0
v1: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_tables_pkg.sv iw_chest_pkg.sv iw_chest_cordic_pipe.sv iw_chest_fir.sv iw_chest_engine.sv iw_chest_engine_miter.sv --top iw_chest_engine_miter -G Victim=1
cover: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_tables_pkg.sv iw_chest_pkg.sv iw_chest_cordic_pipe.sv iw_chest_fir.sv iw_chest_engine.sv iw_chest_engine_miter.sv --top iw_chest_engine_miter -G Victim=0
prep -top iw_chest_engine_miter
memory_map
opt_clean
async2sync
setundef -zero -init iw_chest_engine_miter

[files]
../../rtl/iw_assert.svh
../iw_formal.svh
../../build/formal/small_engine/iw_pkg.sv
../../build/formal/small_engine/iw_chest_pkg.sv
../../build/formal/small_engine/iw_chest_tables_pkg.sv
../../rtl/chest/iw_chest_cordic_pipe.sv
../../rtl/chest/iw_chest_fir.sv
../../rtl/chest/iw_chest_engine.sv
iw_chest_engine_miter.sv
