CHEST_FORMAL_JOBS := formal-chest-write-v0 formal-chest-write-v1 formal-chest-write-v2 \
  formal-chest-write-v3
FORMAL_JOBS += $(CHEST_FORMAL_JOBS)

# isolation of the job queue and of the measurement, run on their own: the queue proof does
# not finish in the time limit, and the measurement proof fails on an event order that its
# harness does not yet exclude
CHEST_FORMAL_OPEN := formal-chest-jobs-v0 formal-chest-jobs-v1 formal-chest-jobs-v2 \
  formal-chest-jobs-v3 formal-chest-jobs-cover formal-chest-meas-v0 formal-chest-meas-v1 \
  formal-chest-meas-v2 formal-chest-meas-v3 formal-chest-meas-cover

CHEST_FORMAL_BUILD := $(BUILD)/formal/chest
CHEST_FORMAL_PKG := $(IW_ROOT)/build/formal/small_chest/iw_pkg.sv

.PHONY: $(CHEST_FORMAL_JOBS) $(CHEST_FORMAL_OPEN)

# the queue and measurement proofs read 2-bit frames and epochs and 4-bit offsets and phases
$(CHEST_FORMAL_PKG): $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/FrameW = 8;/FrameW = 2;/' -e 's/WinOffW = 16;/WinOffW = 4;/' \
	  -e 's/PhaseW = 16;/PhaseW = 4;/' -e 's/EpochW = 4;/EpochW = 2;/' \
	  -e 's/BinShiftW = 5;/BinShiftW = 3;/' $< > $@
	grep -q 'FrameW = 2;' $@ && grep -q 'WinOffW = 4;' $@ && grep -q 'PhaseW = 4;' $@ \
	  && grep -q 'EpochW = 2;' $@ && grep -q 'BinShiftW = 3;' $@

# write side, two copies differing in the bins of carrier v<n>, bmc depth 48
$(CHEST_FORMAL_JOBS): formal-chest-write-%:
	mkdir -p $(CHEST_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/chest && sby -f -d $(CHEST_FORMAL_BUILD)/write_$* chest_write.sby $* \
	  > $(CHEST_FORMAL_BUILD)/write_$*.log 2>&1; rc=$$?; tail -3 $(CHEST_FORMAL_BUILD)/write_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CHEST_FORMAL_BUILD)/write_$*.log; then \
	  echo "RESULT formal-chest-write-$* PASS"; else echo "RESULT formal-chest-write-$* FAIL"; exit 1; fi

# job queue and measurement, copies differing in the payload of carrier v<n>, bmc depth 24
CHEST_JOBS_OPEN := $(filter formal-chest-jobs-%,$(CHEST_FORMAL_OPEN))
CHEST_MEAS_OPEN := $(filter formal-chest-meas-%,$(CHEST_FORMAL_OPEN))

$(CHEST_JOBS_OPEN): formal-chest-jobs-%: $(CHEST_FORMAL_PKG)
	mkdir -p $(CHEST_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/chest && sby -f -d $(CHEST_FORMAL_BUILD)/jobs_$* chest_jobs.sby $* \
	  > $(CHEST_FORMAL_BUILD)/jobs_$*.log 2>&1; rc=$$?; tail -3 $(CHEST_FORMAL_BUILD)/jobs_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CHEST_FORMAL_BUILD)/jobs_$*.log; then \
	  echo "RESULT $@ PASS"; else echo "RESULT $@ FAIL"; exit 1; fi

$(CHEST_MEAS_OPEN): formal-chest-meas-%: $(CHEST_FORMAL_PKG)
	mkdir -p $(CHEST_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/chest && sby -f -d $(CHEST_FORMAL_BUILD)/meas_$* chest_meas.sby $* \
	  > $(CHEST_FORMAL_BUILD)/meas_$*.log 2>&1; rc=$$?; tail -3 $(CHEST_FORMAL_BUILD)/meas_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CHEST_FORMAL_BUILD)/meas_$*.log; then \
	  echo "RESULT $@ PASS"; else echo "RESULT $@ FAIL"; exit 1; fi
