+incdir+${IW_ROOT}/rtl
${IW_ROOT}/rtl/iw_pkg.sv
${IW_ROOT}/rtl/iw_ram_1p.sv
${IW_ROOT}/rtl/iw_ram_2p.sv
${IW_ROOT}/rtl/iw_sram_pkg.sv
${IW_ROOT}/rtl/iw_sram_1p.sv
${IW_ROOT}/rtl/iw_sram_2p.sv
${IW_ROOT}/rtl/iw_rst_sync.sv
-f ${IW_ROOT}/rtl/fe/iw_fe.f
-f ${IW_ROOT}/rtl/ddc/iw_ddc.f
-f ${IW_ROOT}/rtl/sync/iw_sync.f
-f ${IW_ROOT}/rtl/fft/iw_fft.f
-f ${IW_ROOT}/rtl/chest/iw_chest.f
-f ${IW_ROOT}/rtl/eq/iw_eq.f
-f ${IW_ROOT}/rtl/csr/iw_csr.f
${IW_ROOT}/rtl/iw_ofdm_rx.sv
