UNIT_TESTS += test-fe-alias test-fe-alias-chain test-fe-planner test-fe-model test-fe-sections

FE_BUILD := $(BUILD)/fe
FE_SEED ?= $(SEED)
FE_SIM := $(FE_BUILD)/obj/Vtb_fe
FE_SECTIONS_SIM := $(FE_BUILD)/obj_sections/Vtb_fe_sections
FE_RTL := $(wildcard $(IW_ROOT)/rtl/fe/*.sv) $(IW_ROOT)/rtl/fe/iw_fe.f $(IW_ROOT)/rtl/iw_pkg.sv

.PHONY: test-fe-alias test-fe-alias-chain test-fe-planner test-fe-model test-fe-sections

$(FE_SIM): $(IW_ROOT)/dv/fe/tb_fe.sv $(FE_RTL)
	mkdir -p $(FE_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(FE_BUILD)/obj --top-module tb_fe -j 8 -O3 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_pkg.sv -f $(IW_ROOT)/rtl/fe/iw_fe.f \
	  $(IW_ROOT)/dv/fe/tb_fe.sv > $(FE_BUILD)/build.log 2>&1 || (tail -40 $(FE_BUILD)/build.log; exit 1)

$(FE_SECTIONS_SIM): $(IW_ROOT)/dv/fe/tb_fe_sections.sv $(FE_RTL)
	mkdir -p $(FE_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(FE_BUILD)/obj_sections --top-module tb_fe_sections -j 8 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_pkg.sv -f $(IW_ROOT)/rtl/fe/iw_fe.f \
	  $(IW_ROOT)/dv/fe/tb_fe_sections.sv > $(FE_BUILD)/build_sections.log 2>&1 \
	  || (tail -40 $(FE_BUILD)/build_sections.log; exit 1)

test-fe-alias: $(FE_SIM) pyenv
	$(PY) $(IW_ROOT)/dv/fe/test_fe_alias.py --sim $(FE_SIM) --work $(FE_BUILD)/run --seed $(FE_SEED)

test-fe-alias-chain: $(FE_SIM) pyenv
	$(PY) $(IW_ROOT)/dv/fe/test_fe_alias.py --chain --sim $(FE_SIM) --work $(FE_BUILD)/run_chain --seed $(FE_SEED)

test-fe-planner: $(FE_SIM) pyenv
	$(PY) $(IW_ROOT)/dv/fe/test_fe_planner.py --sim $(FE_SIM) --work $(FE_BUILD)/run --seed $(FE_SEED)

test-fe-model: $(FE_SIM) pyenv
	$(PY) $(IW_ROOT)/dv/fe/test_fe_model.py --sim $(FE_SIM) --work $(FE_BUILD)/run --seed $(FE_SEED)

test-fe-sections: $(FE_SECTIONS_SIM)
	$(FE_SECTIONS_SIM) +verilator+rand+reset+2 +verilator+seed+$(FE_SEED) > $(FE_BUILD)/sections.log 2>&1; \
	  status=$$?; grep -E '^(MEASURED|RESULT)' $(FE_BUILD)/sections.log; \
	  if [ $$status -ne 0 ] || grep -qE '%Error|%Fatal|Assertion failed' $(FE_BUILD)/sections.log \
	    || ! grep -q '^RESULT test-fe-sections PASS' $(FE_BUILD)/sections.log; then \
	    tail -20 $(FE_BUILD)/sections.log; exit 1; fi

# the filter design with its double-precision and quantized figures, outside CI (a few minutes)
.PHONY: fe-filters
fe-filters: pyenv
	$(PY) $(IW_ROOT)/scripts/gen_filters.py

# mutant M27 only changes second_q while first_q is invalid or has failed, shown by an equivalence run
FORMAL_JOBS += equiv-fe-m27

.PHONY: equiv-fe-m27
equiv-fe-m27: pyenv
	$(PY) $(IW_ROOT)/dv/chest/equiv/mutant_equiv.py --row M27 --eqy $(IW_ROOT)/dv/fe/equiv/m27.eqy \
	  --work $(BUILD)/equiv/M27 --timeout 1200

# noiseless EVM of the bit-exact front end and DDC model at both ends of every plan run, and a
# 1 MHz grid inside every run outside CI (several minutes)
UNIT_TESTS += test-fe-sweep
FE_SWEEP := PYTHONPATH=$(IW_ROOT)/dv/model OMP_NUM_THREADS=1 $(PY) $(IW_ROOT)/dv/fe/fe_sweep.py

.PHONY: test-fe-sweep fe-sweep
test-fe-sweep: pyenv
	$(FE_SWEEP) --step 0 --jobs 2

fe-sweep: pyenv
	$(FE_SWEEP) --step 1e6 --jobs 3
