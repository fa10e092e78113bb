[tasks]
prove
prove_full
order
cover

[options]
prove: mode prove
prove: depth 4
prove_full: mode prove
prove_full: depth 4
order: mode bmc
order: depth 20
cover: mode cover
cover: depth 20
timeout 420

[engines]
prove: smtbmc yices
prove_full: smtbmc yices
order: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ram_1p.sv iw_eq_pilot.sv iw_eq_buffer.sv iw_eq_buffer_prove.sv --top iw_eq_buffer_prove -G CheckOrder=0
prove_full: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . full/iw_pkg.sv iw_ram_1p.sv iw_eq_pilot.sv iw_eq_buffer.sv iw_eq_buffer_prove.sv --top iw_eq_buffer_prove -G CheckOrder=0 -G Depth=2048
order: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ram_1p.sv iw_eq_pilot.sv iw_eq_buffer.sv iw_eq_buffer_prove.sv --top iw_eq_buffer_prove
cover: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_ram_1p.sv iw_eq_pilot.sv iw_eq_buffer.sv iw_eq_buffer_prove.sv --top iw_eq_buffer_prove
prep -top iw_eq_buffer_prove
memory_map
opt_clean
async2sync

[files]
../../rtl/iw_assert.svh
../iw_formal.svh
../../build/formal/small_eq/iw_pkg.sv
full/iw_pkg.sv ../../rtl/iw_pkg.sv
../../rtl/iw_ram_1p.sv
../../rtl/eq/iw_eq_pilot.sv
../../rtl/eq/iw_eq_buffer.sv
iw_eq_buffer_prove.sv
