# harness properties in simulation
UNIT_TESTS += test-formal-sva

FORMAL_SVA_BUILD := $(BUILD)/formal/sva
FORMAL_SVA_SIM := $(FORMAL_SVA_BUILD)/obj/Vtb_formal_sva
FORMAL_SVA_SRC := $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv $(IW_ROOT)/rtl/iw_ram_2p.sv \
  $(IW_ROOT)/rtl/ddc/iw_ddc_coef_pkg.sv $(IW_ROOT)/rtl/ddc/iw_ddc_pkg.sv \
  $(IW_ROOT)/rtl/ddc/iw_ddc_mixer.sv $(IW_ROOT)/rtl/ddc/iw_ddc_hb1.sv $(IW_ROOT)/rtl/ddc/iw_ddc_hb2.sv \
  $(IW_ROOT)/rtl/ddc/iw_ddc.sv $(IW_ROOT)/rtl/sync/iw_sync_pkg.sv $(IW_ROOT)/rtl/sync/iw_sync_corr.sv \
  $(IW_ROOT)/rtl/chest/iw_chest_tables_pkg.sv $(IW_ROOT)/rtl/chest/iw_chest_pkg.sv \
  $(IW_ROOT)/rtl/chest/iw_chest_cordic_iter.sv $(IW_ROOT)/rtl/chest/iw_chest_cordic_pipe.sv \
  $(IW_ROOT)/rtl/chest/iw_chest_write.sv $(IW_ROOT)/rtl/chest/iw_chest_fir.sv \
  $(IW_ROOT)/rtl/chest/iw_chest_engine.sv \
  $(IW_ROOT)/rtl/chest/iw_chest_meas.sv $(IW_ROOT)/rtl/chest/iw_chest_jobs.sv \
  $(IW_ROOT)/rtl/csr/iw_csr_counter.sv $(IW_ROOT)/rtl/csr/iw_csr_carrier.sv \
  $(IW_ROOT)/rtl/eq/iw_eq_pilot.sv $(IW_ROOT)/rtl/eq/iw_eq_buffer.sv \
  $(IW_ROOT)/formal/ddc/iw_ddc_hb2_miter.sv $(IW_ROOT)/formal/ddc/iw_ddc_miter.sv \
  $(IW_ROOT)/formal/sync/iw_sync_corr_miter.sv $(IW_ROOT)/formal/chest/iw_chest_write_miter.sv \
  $(IW_ROOT)/formal/chest/iw_chest_jobs_miter.sv $(IW_ROOT)/formal/chest/iw_chest_meas_miter.sv \
  $(IW_ROOT)/formal/chest/iw_chest_engine_miter.sv \
  $(IW_ROOT)/formal/csr/iw_csr_carrier_prove.sv $(IW_ROOT)/formal/eq/iw_eq_buffer_prove.sv \
  $(IW_ROOT)/formal/sva/tb_formal_sva.sv

.PHONY: test-formal-sva

# registers without a reset start at zero in both copies, as setundef -zero -init gives the proofs
$(FORMAL_SVA_SIM): $(FORMAL_SVA_SRC) $(IW_ROOT)/formal/iw_formal.svh
	mkdir -p $(FORMAL_SVA_BUILD)
	$(VERILATOR) --binary --timing --assert -DIW_NO_ASSERT --x-initial 0 --x-assign 0 \
	  -Wno-fatal -Wno-lint -Wno-style -Mdir $(FORMAL_SVA_BUILD)/obj --top-module tb_formal_sva -j 4 \
	  --output-split 4000 -MAKEFLAGS OPT_FAST=-O1 \
	  +incdir+$(IW_ROOT)/rtl +incdir+$(IW_ROOT)/formal $(FORMAL_SVA_SRC) \
	  > $(FORMAL_SVA_BUILD)/build.log 2>&1 || (tail -40 $(FORMAL_SVA_BUILD)/build.log; exit 1)

test-formal-sva: $(FORMAL_SVA_SIM)
	cd $(FORMAL_SVA_BUILD) && $(FORMAL_SVA_SIM) +verilator+seed+$(SEED) > run.log 2>&1; rc=$$?; \
	  grep -E '^(RESULT|MEASURED)|%Error|Assertion' run.log | head -20; \
	  test $$rc -eq 0 && grep -q '^RESULT test-formal-sva PASS' run.log && ! grep -q -E '%Error|Assertion failed' run.log
