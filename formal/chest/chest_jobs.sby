[tasks]
v0
v1
v2
v3
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 24
timeout 420

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
v0: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_pkg.sv iw_chest_jobs.sv iw_chest_jobs_miter.sv --top iw_chest_jobs_miter -G Victim=0
v1: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_pkg.sv iw_chest_jobs.sv iw_chest_jobs_miter.sv --top iw_chest_jobs_miter -G Victim=1
v2: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_pkg.sv iw_chest_jobs.sv iw_chest_jobs_miter.sv --top iw_chest_jobs_miter -G Victim=2
v3: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_pkg.sv iw_chest_jobs.sv iw_chest_jobs_miter.sv --top iw_chest_jobs_miter -G Victim=3
cover: read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_chest_pkg.sv iw_chest_jobs.sv iw_chest_jobs_miter.sv --top iw_chest_jobs_miter -G Victim=0
prep -top iw_chest_jobs_miter
memory_map
opt_clean
async2sync
setundef -zero -init

[files]
../../rtl/iw_assert.svh
../iw_formal.svh
../../build/formal/small_chest/iw_pkg.sv
../../build/formal/small_chest/iw_chest_pkg.sv
../../rtl/chest/iw_chest_jobs.sv
iw_chest_jobs_miter.sv
