UNIT_TESTS += test-ddc-model-match test-fe-model-match

UNITMODELS_BUILD := $(BUILD)/unitmodels
UNITMODELS_SEED ?= $(SEED)
UNITMODELS_VFLAGS := --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j 8 -O3 \
  +incdir+$(IW_ROOT)/rtl
UM_DDC_SIM := $(UNITMODELS_BUILD)/ddc/obj/Vtb_um_ddc

.PHONY: test-ddc-model-match test-fe-model-match

$(UM_DDC_SIM): $(IW_ROOT)/dv/unitmodels/tb_um_ddc.sv $(wildcard $(IW_ROOT)/rtl/ddc/*.sv) $(IW_ROOT)/rtl/ddc/iw_ddc.f \
    $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(UNITMODELS_BUILD)/ddc
	$(VERILATOR) $(UNITMODELS_VFLAGS) -Mdir $(UNITMODELS_BUILD)/ddc/obj --top-module tb_um_ddc \
	  $(IW_ROOT)/rtl/iw_pkg.sv -f $(IW_ROOT)/rtl/ddc/iw_ddc.f $(IW_ROOT)/dv/unitmodels/tb_um_ddc.sv \
	  > $(UNITMODELS_BUILD)/ddc/build.log 2>&1 || (tail -40 $(UNITMODELS_BUILD)/ddc/build.log; exit 1)

test-ddc-model-match: $(UM_DDC_SIM) $(VENV)/.done
	$(PY) $(IW_ROOT)/dv/unitmodels/ddc_match.py --sim $(UM_DDC_SIM) --work $(UNITMODELS_BUILD)/ddc/run \
	  --seed $(UNITMODELS_SEED)

UM_FE_SIM := $(UNITMODELS_BUILD)/fe/obj/Vtb_um_fe

$(UM_FE_SIM): $(IW_ROOT)/dv/unitmodels/tb_um_fe.sv $(wildcard $(IW_ROOT)/rtl/fe/*.sv) $(IW_ROOT)/rtl/fe/iw_fe.f \
    $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(UNITMODELS_BUILD)/fe
	$(VERILATOR) $(UNITMODELS_VFLAGS) -Mdir $(UNITMODELS_BUILD)/fe/obj --top-module tb_um_fe \
	  $(IW_ROOT)/rtl/iw_pkg.sv -f $(IW_ROOT)/rtl/fe/iw_fe.f $(IW_ROOT)/dv/unitmodels/tb_um_fe.sv \
	  > $(UNITMODELS_BUILD)/fe/build.log 2>&1 || (tail -40 $(UNITMODELS_BUILD)/fe/build.log; exit 1)

test-fe-model-match: $(UM_FE_SIM) $(VENV)/.done
	$(PY) $(IW_ROOT)/dv/unitmodels/fe_match.py --sim $(UM_FE_SIM) --work $(UNITMODELS_BUILD)/fe/run \
	  --seed $(UNITMODELS_SEED)

# the first halfband alone, driven past both saturation limits, which iw_ddc's inputs cannot reach
UNIT_TESTS += test-ddc-hb1-saturation

UM_HB1_SIM := $(UNITMODELS_BUILD)/ddc_hb1/obj/Vtb_um_ddc_hb1

.PHONY: test-ddc-hb1-saturation

$(UM_HB1_SIM): $(IW_ROOT)/dv/unitmodels/tb_um_ddc_hb1.sv $(wildcard $(IW_ROOT)/rtl/ddc/*.sv) \
    $(IW_ROOT)/rtl/ddc/iw_ddc.f $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(UNITMODELS_BUILD)/ddc_hb1
	$(VERILATOR) $(UNITMODELS_VFLAGS) -Mdir $(UNITMODELS_BUILD)/ddc_hb1/obj --top-module tb_um_ddc_hb1 \
	  $(IW_ROOT)/rtl/iw_pkg.sv -f $(IW_ROOT)/rtl/ddc/iw_ddc.f $(IW_ROOT)/dv/unitmodels/tb_um_ddc_hb1.sv \
	  > $(UNITMODELS_BUILD)/ddc_hb1/build.log 2>&1 || (tail -40 $(UNITMODELS_BUILD)/ddc_hb1/build.log; exit 1)

test-ddc-hb1-saturation: $(UM_HB1_SIM) $(VENV)/.done
	$(PY) $(IW_ROOT)/dv/unitmodels/ddc_hb1_match.py --sim $(UM_HB1_SIM) --work $(UNITMODELS_BUILD)/ddc_hb1/run \
	  --seed $(UNITMODELS_SEED)
