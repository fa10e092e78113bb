[tasks]
prove

[options]
prove: mode prove
prove: depth 4
timeout 420

[engines]
prove: smtbmc yices

[script]
read_slang -DIW_FORMAL -DIW_NO_ASSERT -I . iw_pkg.sv iw_csr_counter.sv iw_csr_carrier.sv iw_csr.sv iw_csr_prove.sv --top iw_csr_prove
prep -top iw_csr_prove
async2sync

[files]
../../rtl/iw_assert.svh
../iw_formal.svh
../../rtl/iw_pkg.sv
../../rtl/csr/iw_csr_counter.sv
../../rtl/csr/iw_csr_carrier.sv
../../rtl/csr/iw_csr.sv
iw_csr_prove.sv
