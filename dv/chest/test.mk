CHEST_BUILD := $(BUILD)/chest
CHEST_CASES := basic full drift rfail restart sets flat refsum rback wrap early drop cordic popclock noise fade
CHEST_SIM := $(CHEST_BUILD)/obj/Viw_chest_tb

UNIT_TESTS += $(addprefix test-chest-,$(CHEST_CASES))
RAM_UNWRITTEN_TESTS += $(addprefix test-chest-,$(CHEST_CASES))
UNIT_TESTS += $(addsuffix -unwritten,$(addprefix test-chest-,$(CHEST_CASES)))

.PHONY: chest-sim

chest-sim: $(CHEST_SIM)

$(CHEST_SIM): $(wildcard $(IW_ROOT)/rtl/chest/*.sv) $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv \
  $(IW_ROOT)/rtl/iw_ram_2p.sv $(IW_ROOT)/dv/chest/iw_chest_tb.sv
	mkdir -p $(CHEST_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
	  $(RAM_CHECK) -j 8 --top-module iw_chest_tb -Mdir $(CHEST_BUILD)/obj -O2 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv \
	  $(IW_ROOT)/rtl/iw_ram_2p.sv -f $(IW_ROOT)/rtl/chest/iw_chest.f $(IW_ROOT)/dv/chest/iw_chest_tb.sv

define CHEST_CASE_RULE
.PHONY: test-chest-$(1)
test-chest-$(1): $(CHEST_SIM) pyenv
	mkdir -p $(CHEST_BUILD)/$(1)$(RAM_SUFFIX)
	$(PY) $(IW_ROOT)/dv/chest/chest_case.py gen $(1) --dir $(CHEST_BUILD)/$(1)$(RAM_SUFFIX)
	$(CHEST_SIM) +stim=$(CHEST_BUILD)/$(1)$(RAM_SUFFIX)/stim.txt +log=$(CHEST_BUILD)/$(1)$(RAM_SUFFIX)/out.txt \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) $(RAM_PLUSARG) > $(CHEST_BUILD)/$(1)$(RAM_SUFFIX)/sim.log 2>&1; \
	  status=$$$$?; cat $(CHEST_BUILD)/$(1)$(RAM_SUFFIX)/sim.log | grep -v "^RE " | tail -20; \
	  grep -q "testbench finished" $(CHEST_BUILD)/$(1)$(RAM_SUFFIX)/sim.log || { echo "RESULT chest_$(1) FAIL (simulation did not finish, status $$$$status)"; exit 1; }
	@$(call ram_lines,$(CHEST_BUILD)/$(1)$(RAM_SUFFIX)/sim.log,chest_$(1))
	cat $(CHEST_BUILD)/$(1)$(RAM_SUFFIX)/sim.log >> $(CHEST_BUILD)/$(1)$(RAM_SUFFIX)/out.txt
	$(PY) $(IW_ROOT)/dv/chest/chest_case.py check $(1) --dir $(CHEST_BUILD)/$(1)$(RAM_SUFFIX) \
	  --log $(CHEST_BUILD)/$(1)$(RAM_SUFFIX)/out.txt
endef

$(foreach case,$(CHEST_CASES),$(eval $(call CHEST_CASE_RULE,$(case))))

# the reset value of M11 is never observed, shown by an equivalence run
FORMAL_JOBS += equiv-chest-m11

.PHONY: equiv-chest-m11
equiv-chest-m11: pyenv
	$(PY) $(IW_ROOT)/dv/chest/equiv/mutant_equiv.py --row M11 --eqy $(IW_ROOT)/dv/chest/equiv/m11.eqy \
	  --work $(BUILD)/equiv/M11
