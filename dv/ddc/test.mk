UNIT_TESTS += test-ddc

DDC_BUILD := $(BUILD)/ddc
DDC_SEED ?= $(SEED)
DDC_SIM := $(DDC_BUILD)/obj/Vtb_ddc

.PHONY: test-ddc

$(DDC_SIM): $(IW_ROOT)/dv/ddc/tb_ddc.sv $(wildcard $(IW_ROOT)/rtl/ddc/*.sv) $(IW_ROOT)/rtl/ddc/iw_ddc.f
	mkdir -p $(DDC_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(DDC_BUILD)/obj --top-module tb_ddc -j 8 -O3 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_pkg.sv -f $(IW_ROOT)/rtl/ddc/iw_ddc.f \
	  $(IW_ROOT)/dv/ddc/tb_ddc.sv > $(DDC_BUILD)/build.log 2>&1 || (tail -40 $(DDC_BUILD)/build.log; exit 1)

test-ddc: $(DDC_SIM) pyenv
	$(PY) $(IW_ROOT)/dv/ddc/test_ddc.py --sim $(DDC_SIM) --work $(DDC_BUILD)/run --seed $(DDC_SEED)

# mutant M41 against the unmutated second halfband
FORMAL_JOBS += equiv-ddc-m41

.PHONY: equiv-ddc-m41
equiv-ddc-m41: pyenv
	$(PY) $(IW_ROOT)/dv/chest/equiv/mutant_equiv.py --row M41 --eqy $(IW_ROOT)/dv/ddc/equiv/m41.eqy \
	  --work $(BUILD)/equiv/M41
