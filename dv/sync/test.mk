SYNC_BUILD := $(BUILD)/sync
SYNC_TB := $(SYNC_BUILD)/obj_tb/tb_sync
SYNC_SRC := $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv \
	$(wildcard $(IW_ROOT)/rtl/sync/*.sv) $(IW_ROOT)/dv/sync/tb_sync.sv
SYNC_RUN := +verilator+rand+reset+2 +verilator+seed+$(SEED) $(RAM_PLUSARG)
SYNC_WORK := $(SYNC_BUILD)$(RAM_SUFFIX)
SYNC_RAM_TESTS := test-sync-unit test-sync-detect test-sync-cut-plateau test-sync-restart-clock \
  test-sync-slip-on-s test-sync-track-checks

UNIT_TESTS += test-sync-unit test-sync-detect test-sync-rsearch-margin test-sync-cut-plateau \
  test-sync-restart-clock test-sync-slip-on-s test-sync-track-checks
UNIT_TESTS += $(addsuffix -unwritten,$(SYNC_RAM_TESTS))
RAM_UNWRITTEN_TESTS += $(SYNC_RAM_TESTS)

.PHONY: test-sync-unit test-sync-detect test-sync-rsearch-margin test-sync-cut-plateau \
  test-sync-restart-clock test-sync-slip-on-s test-sync-track-checks

$(SYNC_TB): $(SYNC_SRC) $(IW_ROOT)/rtl/sync/iw_sync.f
	mkdir -p $(SYNC_BUILD)
	cd $(SYNC_BUILD) && $(VERILATOR) --binary --timing --assert --x-initial unique -O2 -j 8 \
		-Wno-fatal -Wno-lint -Wno-style $(RAM_CHECK) +incdir+$(IW_ROOT)/rtl \
		$(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv -f $(IW_ROOT)/rtl/sync/iw_sync.f \
		$(IW_ROOT)/dv/sync/tb_sync.sv --top-module tb_sync --Mdir obj_tb -o tb_sync

test-sync-unit: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_WORK)/directed --mode directed --seed $(SEED)
	$(SYNC_TB) +stim=$(SYNC_WORK)/directed +mode=directed $(SYNC_RUN) | tee $(SYNC_WORK)/unit.log
	grep -q "^RESULT sync_unit PASS" $(SYNC_WORK)/unit.log
	@$(call ram_lines,$(SYNC_WORK)/unit.log,sync_unit)
	! grep -q "FAIL\|%Error" $(SYNC_WORK)/unit.log

test-sync-detect: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_WORK)/campaign --mode campaign --trials 400 --seed $(SEED)
	$(SYNC_TB) +stim=$(SYNC_WORK)/campaign +mode=campaign $(SYNC_RUN) | tee $(SYNC_WORK)/detect.log
	grep -q "^RESULT sync_detect PASS" $(SYNC_WORK)/detect.log
	@$(call ram_lines,$(SYNC_WORK)/detect.log,sync_detect)
	! grep -q "%Error" $(SYNC_WORK)/detect.log

# first S rising across the end of the hold-off at 3 dB, expected detection on the next S
test-sync-cut-plateau: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_WORK)/cut --mode cut --seed $(SEED)
	$(SYNC_TB) +stim=$(SYNC_WORK)/cut +mode=cut $(SYNC_RUN) | tee $(SYNC_WORK)/cut.log
	grep -q "^RESULT sync_cut PASS" $(SYNC_WORK)/cut.log
	@$(call ram_lines,$(SYNC_WORK)/cut.log,sync_cut)
	! grep -q "FAIL\|%Error" $(SYNC_WORK)/cut.log

# restart of each carrier in the clock of a data symbol's first sample on sym_o
test-sync-restart-clock: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_WORK)/restart --mode restart --seed $(SEED)
	$(SYNC_TB) +stim=$(SYNC_WORK)/restart +mode=restart $(SYNC_RUN) | tee $(SYNC_WORK)/restart.log
	grep -q "^RESULT sync_restart PASS" $(SYNC_WORK)/restart.log
	@$(call ram_lines,$(SYNC_WORK)/restart.log,sync_restart)
	! grep -q "FAIL\|%Error" $(SYNC_WORK)/restart.log

# R checks failing in track while S checks pass, a faded frame and faded S symbols, at fail
# limits 0 to 3; lock lost exactly where the check rule puts it
test-sync-track-checks: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_WORK)/checks --mode checks --seed $(SEED)
	$(SYNC_TB) +stim=$(SYNC_WORK)/checks +mode=checks $(SYNC_RUN) | tee $(SYNC_WORK)/checks.log
	grep -q "^RESULT sync_checks PASS" $(SYNC_WORK)/checks.log
	@$(call ram_lines,$(SYNC_WORK)/checks.log,sync_checks)
	! grep -q "FAIL\|%Error" $(SYNC_WORK)/checks.log

# the directed frames with slips at the start of S and again without the measurements that order
# them; the correlator's centres must be the same sample in both runs
test-sync-slip-on-s: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_WORK)/slip --mode directed --seed $(SEED)
	rm -f $(SYNC_WORK)/slip/centres_slip.txt $(SYNC_WORK)/slip/centres_held.txt
	$(SYNC_TB) +stim=$(SYNC_WORK)/slip +mode=directed +centres=$(SYNC_WORK)/slip/centres_slip.txt \
	  $(SYNC_RUN) > $(SYNC_WORK)/slip_on_s.log
	$(SYNC_TB) +stim=$(SYNC_WORK)/slip +mode=directed +hold_meas=1 \
	  +centres=$(SYNC_WORK)/slip/centres_held.txt $(SYNC_RUN) > $(SYNC_WORK)/slip_held.log
	grep "sync_slip_on_s\|^RESULT\|^MEASURED ram-unwritten" $(SYNC_WORK)/slip_on_s.log
	grep "^RESULT\|^MEASURED ram-unwritten" $(SYNC_WORK)/slip_held.log
	@$(call ram_lines,$(SYNC_WORK)/slip_on_s.log,sync_slip_on_s)
	@$(call ram_lines,$(SYNC_WORK)/slip_held.log,sync_slip_on_s)
	@if grep -q "^RESULT sync_unit PASS" $(SYNC_WORK)/slip_on_s.log && \
	  grep -q "^RESULT sync_unit PASS" $(SYNC_WORK)/slip_held.log && \
	  ! grep -q "FAIL\|%Error" $(SYNC_WORK)/slip_on_s.log $(SYNC_WORK)/slip_held.log && \
	  test -s $(SYNC_WORK)/slip/centres_slip.txt && \
	  cmp -s $(SYNC_WORK)/slip/centres_slip.txt $(SYNC_WORK)/slip/centres_held.txt; then \
	  echo "RESULT sync_slip_on_s PASS ($$(wc -l < $(SYNC_WORK)/slip/centres_slip.txt) centres equal)"; \
	else echo "RESULT sync_slip_on_s FAIL"; exit 1; fi

test-sync-rsearch-margin:
	$(PY) $(IW_ROOT)/dv/sync/rsearch_margin.py 300

# the reset value of M16 is never observed, shown by an equivalence run
FORMAL_JOBS += equiv-sync-m16

.PHONY: equiv-sync-m16
equiv-sync-m16: pyenv
	$(PY) $(IW_ROOT)/dv/chest/equiv/mutant_equiv.py --row M16 --eqy $(IW_ROOT)/dv/sync/equiv/m16.eqy \
	  --work $(BUILD)/equiv/M16 --timeout 2400

# mutant M42 against the unmutated correlator
FORMAL_JOBS += equiv-sync-m42

.PHONY: equiv-sync-m42
equiv-sync-m42: pyenv
	$(PY) $(IW_ROOT)/dv/chest/equiv/mutant_equiv.py --row M42 --eqy $(IW_ROOT)/dv/sync/equiv/m42.eqy \
	  --work $(BUILD)/equiv/M42
