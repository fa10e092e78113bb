SYNC_BUILD := $(BUILD)/sync
SYNC_TB := $(SYNC_BUILD)/obj_tb/tb_sync
SYNC_SRC := $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv \
	$(wildcard $(IW_ROOT)/rtl/sync/*.sv) $(IW_ROOT)/dv/sync/tb_sync.sv
SYNC_RUN := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS += test-sync-unit test-sync-detect test-sync-rsearch-margin test-sync-cut-plateau \
  test-sync-restart-clock test-sync-slip-on-s

.PHONY: test-sync-unit test-sync-detect test-sync-rsearch-margin test-sync-cut-plateau \
  test-sync-restart-clock test-sync-slip-on-s

$(SYNC_TB): $(SYNC_SRC) $(IW_ROOT)/rtl/sync/iw_sync.f
	mkdir -p $(SYNC_BUILD)
	cd $(SYNC_BUILD) && $(VERILATOR) --binary --timing --assert --x-initial unique -O2 -j 8 \
		-Wno-fatal -Wno-lint -Wno-style +incdir+$(IW_ROOT)/rtl \
		$(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv -f $(IW_ROOT)/rtl/sync/iw_sync.f \
		$(IW_ROOT)/dv/sync/tb_sync.sv --top-module tb_sync --Mdir obj_tb -o tb_sync

test-sync-unit: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_BUILD)/directed --mode directed --seed $(SEED)
	$(SYNC_TB) +stim=$(SYNC_BUILD)/directed +mode=directed $(SYNC_RUN) | tee $(SYNC_BUILD)/unit.log
	grep -q "^RESULT sync_unit PASS" $(SYNC_BUILD)/unit.log
	! grep -q "FAIL\|%Error" $(SYNC_BUILD)/unit.log

test-sync-detect: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_BUILD)/campaign --mode campaign --trials 400 --seed $(SEED)
	$(SYNC_TB) +stim=$(SYNC_BUILD)/campaign +mode=campaign $(SYNC_RUN) | tee $(SYNC_BUILD)/detect.log
	grep -q "^RESULT sync_detect PASS" $(SYNC_BUILD)/detect.log
	! grep -q "%Error" $(SYNC_BUILD)/detect.log

# first S rising across the end of the hold-off at 3 dB, expected detection on the next S
test-sync-cut-plateau: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_BUILD)/cut --mode cut --seed $(SEED)
	$(SYNC_TB) +stim=$(SYNC_BUILD)/cut +mode=cut $(SYNC_RUN) | tee $(SYNC_BUILD)/cut.log
	grep -q "^RESULT sync_cut PASS" $(SYNC_BUILD)/cut.log
	! grep -q "FAIL\|%Error" $(SYNC_BUILD)/cut.log

# restart of each carrier in the clock of a data symbol's first sample on sym_o
test-sync-restart-clock: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_BUILD)/restart --mode restart --seed $(SEED)
	$(SYNC_TB) +stim=$(SYNC_BUILD)/restart +mode=restart $(SYNC_RUN) | tee $(SYNC_BUILD)/restart.log
	grep -q "^RESULT sync_restart PASS" $(SYNC_BUILD)/restart.log
	! grep -q "FAIL\|%Error" $(SYNC_BUILD)/restart.log

# the directed frames with slips at the start of S and again without the measurements that order
# them; the correlator's centres must be the same sample in both runs
test-sync-slip-on-s: $(SYNC_TB)
	$(PY) $(IW_ROOT)/dv/sync/gen_sync_stim.py --out $(SYNC_BUILD)/slip --mode directed --seed $(SEED)
	rm -f $(SYNC_BUILD)/slip/centres_slip.txt $(SYNC_BUILD)/slip/centres_held.txt
	$(SYNC_TB) +stim=$(SYNC_BUILD)/slip +mode=directed +centres=$(SYNC_BUILD)/slip/centres_slip.txt \
	  $(SYNC_RUN) > $(SYNC_BUILD)/slip_on_s.log
	$(SYNC_TB) +stim=$(SYNC_BUILD)/slip +mode=directed +hold_meas=1 \
	  +centres=$(SYNC_BUILD)/slip/centres_held.txt $(SYNC_RUN) > $(SYNC_BUILD)/slip_held.log
	grep "sync_slip_on_s\|^RESULT" $(SYNC_BUILD)/slip_on_s.log
	grep "^RESULT" $(SYNC_BUILD)/slip_held.log
	@if grep -q "^RESULT sync_unit PASS" $(SYNC_BUILD)/slip_on_s.log && \
	  grep -q "^RESULT sync_unit PASS" $(SYNC_BUILD)/slip_held.log && \
	  ! grep -q "FAIL\|%Error" $(SYNC_BUILD)/slip_on_s.log $(SYNC_BUILD)/slip_held.log && \
	  test -s $(SYNC_BUILD)/slip/centres_slip.txt && \
	  cmp -s $(SYNC_BUILD)/slip/centres_slip.txt $(SYNC_BUILD)/slip/centres_held.txt; then \
	  echo "RESULT sync_slip_on_s PASS ($$(wc -l < $(SYNC_BUILD)/slip/centres_slip.txt) centres equal)"; \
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
