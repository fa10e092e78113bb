UNIT_TESTS += test-eq test-eq-unwritten
RAM_UNWRITTEN_TESTS += test-eq

EQ_BUILD := $(BUILD)/eq
EQ_WORK := $(EQ_BUILD)$(RAM_SUFFIX)
EQ_SEED ?= $(SEED)

.PHONY: test-eq

$(EQ_BUILD)/obj/Vtb_eq: $(IW_ROOT)/dv/eq/tb_eq.sv $(wildcard $(IW_ROOT)/rtl/eq/*.sv) $(IW_ROOT)/rtl/eq/iw_eq.f \
  $(IW_ROOT)/rtl/iw_ram_1p.sv
	mkdir -p $(EQ_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  $(RAM_CHECK) -Mdir $(EQ_BUILD)/obj --top-module tb_eq -j 8 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv \
	  -f $(IW_ROOT)/rtl/eq/iw_eq.f $(IW_ROOT)/dv/eq/tb_eq.sv \
	  > $(EQ_BUILD)/build.log 2>&1 || (tail -40 $(EQ_BUILD)/build.log; exit 1)

test-eq: $(EQ_BUILD)/obj/Vtb_eq
	mkdir -p $(EQ_WORK)
	$(PY) $(IW_ROOT)/scripts/gen_recip.py --out $(EQ_WORK)/iw_eq_recip_pkg.sv
	@if diff -q $(EQ_WORK)/iw_eq_recip_pkg.sv $(IW_ROOT)/rtl/eq/iw_eq_recip_pkg.sv; then \
	  echo "RESULT eq-seed-table PASS"; else echo "RESULT eq-seed-table FAIL"; exit 1; fi
	$(PY) $(IW_ROOT)/dv/eq/eq_check.py gen --build $(EQ_WORK) --seed $(EQ_SEED)
	cd $(EQ_WORK) && rm -f recip_out.txt mmse_out.txt unit.log && $(EQ_BUILD)/obj/Vtb_eq \
	  +verilator+rand+reset+2 +verilator+seed+$(EQ_SEED) +seed=$(EQ_SEED) +build=$(EQ_WORK) $(RAM_PLUSARG) \
	  > run.log 2>&1; rc=$$?; grep -E '^(RESULT|MEASURED)|Error|ERROR' run.log | head -50; \
	  test $$rc -eq 0 && grep -q '^RESULT eq-testbench PASS' run.log
	@$(call ram_lines,$(EQ_WORK)/run.log,eq-testbench)
	$(PY) $(IW_ROOT)/dv/eq/eq_check.py check --build $(EQ_WORK)

# mutant M34 against the unmutated output buffer
FORMAL_JOBS += equiv-eq-m34

.PHONY: equiv-eq-m34
equiv-eq-m34: pyenv
	$(PY) $(IW_ROOT)/dv/chest/equiv/mutant_equiv.py --row M34 --eqy $(IW_ROOT)/dv/eq/equiv/m34.eqy \
	  --work $(BUILD)/equiv/M34
