CHEST_FORMAL_JOBS := formal-chest-write-v0 formal-chest-write-v1 formal-chest-write-v2 \
  formal-chest-write-v3
CHEST_JOBS_JOBS := formal-chest-jobs-v0 formal-chest-jobs-v1 formal-chest-jobs-v2 \
  formal-chest-jobs-v3
CHEST_MEAS_JOBS := formal-chest-meas-v0 formal-chest-meas-v1
CHEST_ENGINE_JOBS := formal-chest-engine-v0 formal-chest-engine-v1
FORMAL_JOBS += $(CHEST_FORMAL_JOBS) $(CHEST_JOBS_JOBS) $(CHEST_MEAS_JOBS) $(CHEST_ENGINE_JOBS)

# reachability checks, run on their own
CHEST_FORMAL_EXTRA := formal-chest-jobs-cover formal-chest-meas-cover formal-chest-engine-cover

CHEST_FORMAL_BUILD := $(BUILD)/formal/chest
CHEST_FORMAL_PKG := $(IW_ROOT)/build/formal/small_chest/iw_pkg.sv
CHEST_QUEUE_PKG := $(IW_ROOT)/build/formal/small_chest/iw_chest_pkg.sv

.PHONY: $(CHEST_FORMAL_JOBS) $(CHEST_JOBS_JOBS) $(CHEST_MEAS_JOBS) $(CHEST_ENGINE_JOBS) \
  $(CHEST_FORMAL_EXTRA)

# Jobs that run side by side build the same reduced packages, so each is written under a
# temporary name and renamed, and no job reads a half-written file.

# the queue proof reads 2-bit frames and epochs, 4-bit offsets and phases and 3-bit bin shifts
$(CHEST_FORMAL_PKG): $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/FrameW = 8;/FrameW = 2;/' -e 's/WinOffW = 16;/WinOffW = 4;/' \
	  -e 's/PhaseW = 16;/PhaseW = 4;/' -e 's/EpochW = 4;/EpochW = 2;/' \
	  -e 's/BinShiftW = 5;/BinShiftW = 3;/' $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'FrameW = 2;' $@ && grep -q 'WinOffW = 4;' $@ && grep -q 'PhaseW = 4;' $@ \
	  && grep -q 'EpochW = 2;' $@ && grep -q 'BinShiftW = 3;' $@

# and a job queue of four entries instead of eight
$(CHEST_QUEUE_PKG): $(IW_ROOT)/rtl/chest/iw_chest_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/QueueDepth = 8;/QueueDepth = 4;/' -e 's/QueuePtrW = 3;/QueuePtrW = 2;/' \
	  $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'QueueDepth = 4;' $@ && grep -q 'QueuePtrW = 2;' $@

# write side, two copies differing in the bins of carrier v<n>, bmc depth 48
$(CHEST_FORMAL_JOBS): formal-chest-write-%:
	mkdir -p $(CHEST_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/chest && sby -f -d $(CHEST_FORMAL_BUILD)/write_$* chest_write.sby $* \
	  > $(CHEST_FORMAL_BUILD)/write_$*.log 2>&1; rc=$$?; tail -3 $(CHEST_FORMAL_BUILD)/write_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CHEST_FORMAL_BUILD)/write_$*.log; then \
	  echo "RESULT formal-chest-write-$* PASS"; else echo "RESULT formal-chest-write-$* FAIL"; exit 1; fi

# job queue, copies differing in the payload of carrier v<n>, unbounded by abc pdr
$(CHEST_JOBS_JOBS) formal-chest-jobs-cover: formal-chest-jobs-%: $(CHEST_FORMAL_PKG) $(CHEST_QUEUE_PKG)
	mkdir -p $(CHEST_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/chest && sby -f -d $(CHEST_FORMAL_BUILD)/jobs_$* chest_jobs.sby $* \
	  > $(CHEST_FORMAL_BUILD)/jobs_$*.log 2>&1; rc=$$?; tail -3 $(CHEST_FORMAL_BUILD)/jobs_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CHEST_FORMAL_BUILD)/jobs_$*.log; then \
	  echo "RESULT $@ PASS"; else echo "RESULT $@ FAIL"; exit 1; fi

# the measurement proof reads two carriers, the reduced tag widths above, 4-bit samples, 12-bit
# cordic and noise words, 14-bit energies and a cordic of one iteration
CHEST_MEAS_SMALL := $(IW_ROOT)/build/formal/small_meas
CHEST_MEAS_PKGS := $(CHEST_MEAS_SMALL)/iw_pkg.sv $(CHEST_MEAS_SMALL)/iw_chest_pkg.sv \
  $(CHEST_MEAS_SMALL)/iw_chest_tables_pkg.sv

$(CHEST_MEAS_SMALL)/iw_pkg.sv: $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/NumCarriers = 4;/NumCarriers = 2;/' -e 's/CarrierW = 2;/CarrierW = 1;/' \
	  -e 's/FrameW = 8;/FrameW = 2;/' -e 's/WinOffW = 16;/WinOffW = 4;/' -e 's/PhaseW = 16;/PhaseW = 4;/' \
	  -e 's/EpochW = 4;/EpochW = 2;/' -e 's/BinShiftW = 5;/BinShiftW = 3;/' \
	  -e 's/SampleW = 16;/SampleW = 4;/' -e 's/NoiseW = 32;/NoiseW = 12;/' $< > $@.$$$$ && mv $@.$$$$ $@
	for rule in 'NumCarriers = 2;' 'CarrierW = 1;' 'FrameW = 2;' 'WinOffW = 4;' 'PhaseW = 4;' \
	  'EpochW = 2;' 'BinShiftW = 3;' 'SampleW = 4;' 'NoiseW = 12;'; do grep -q "$$rule" $@ || exit 1; done

$(CHEST_MEAS_SMALL)/iw_chest_pkg.sv: $(IW_ROOT)/rtl/chest/iw_chest_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/CordicW = 34;/CordicW = 12;/' -e 's/EnergyW = 38;/EnergyW = 14;/' \
	  -e 's/StoreAddrW = 9;/StoreAddrW = 8;/' $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'CordicW = 12;' $@ && grep -q 'EnergyW = 14;' $@ && grep -q 'StoreAddrW = 8;' $@

$(CHEST_MEAS_SMALL)/iw_chest_tables_pkg.sv: $(IW_ROOT)/rtl/chest/iw_chest_tables_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/CordicIter = 16;/CordicIter = 1;/' $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'CordicIter = 1;' $@

# measurement, copies differing in the pilot values, window offsets and reference sums of
# carrier v<n>, bmc depth 24
$(CHEST_MEAS_JOBS) formal-chest-meas-cover: formal-chest-meas-%: $(CHEST_MEAS_PKGS)
	mkdir -p $(CHEST_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/chest && sby -f -d $(CHEST_FORMAL_BUILD)/meas_$* chest_meas.sby $* \
	  > $(CHEST_FORMAL_BUILD)/meas_$*.log 2>&1; rc=$$?; tail -3 $(CHEST_FORMAL_BUILD)/meas_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CHEST_FORMAL_BUILD)/meas_$*.log; then \
	  echo "RESULT $@ PASS"; else echo "RESULT $@ FAIL"; exit 1; fi

# the engine proof reads two carriers, 12 active subcarriers, the tag widths of the queue proof,
# 4-bit samples, 12-bit cordic and noise words, 16-bit reference sums, a cordic of one iteration,
# interpolation rows of two taps and an identity output turn
CHEST_ENGINE_SMALL := $(IW_ROOT)/build/formal/small_engine
CHEST_ENGINE_PKGS := $(CHEST_ENGINE_SMALL)/iw_pkg.sv $(CHEST_ENGINE_SMALL)/iw_chest_pkg.sv \
  $(CHEST_ENGINE_SMALL)/iw_chest_tables_pkg.sv

$(CHEST_ENGINE_SMALL)/iw_pkg.sv: $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/NumCarriers = 4;/NumCarriers = 2;/' -e 's/CarrierW = 2;/CarrierW = 1;/' \
	  -e 's/FrameW = 8;/FrameW = 2;/' -e 's/WinOffW = 16;/WinOffW = 4;/' -e 's/PhaseW = 16;/PhaseW = 4;/' \
	  -e 's/EpochW = 4;/EpochW = 2;/' -e 's/BinShiftW = 5;/BinShiftW = 3;/' \
	  -e 's/SampleW = 16;/SampleW = 4;/' -e 's/NoiseW = 32;/NoiseW = 12;/' \
	  -e 's/NumActive = 768;/NumActive = 12;/' -e 's/DcIndex = 384;/DcIndex = 6;/' $< > $@.$$$$ && mv $@.$$$$ $@
	for rule in 'NumCarriers = 2;' 'CarrierW = 1;' 'FrameW = 2;' 'WinOffW = 4;' 'PhaseW = 4;' \
	  'EpochW = 2;' 'BinShiftW = 3;' 'SampleW = 4;' 'NoiseW = 12;' 'NumActive = 12;' 'DcIndex = 6;'; do \
	  grep -q "$$rule" $@ || exit 1; done

$(CHEST_ENGINE_SMALL)/iw_chest_pkg.sv: $(IW_ROOT)/rtl/chest/iw_chest_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/CordicW = 34;/CordicW = 12;/' -e 's/RefSumW = 42;/RefSumW = 16;/' \
	  $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'CordicW = 12;' $@ && grep -q 'RefSumW = 16;' $@

$(CHEST_ENGINE_SMALL)/iw_chest_tables_pkg.sv: $(IW_ROOT)/rtl/chest/iw_chest_tables_pkg.sv \
  $(IW_ROOT)/formal/chest/engine_tables.awk
	mkdir -p $(dir $@)
	sed -e 's/CordicIter = 16;/CordicIter = 1;/' $< | awk -f $(IW_ROOT)/formal/chest/engine_tables.awk \
	  > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'CordicIter = 1;' $@

# engine, copies differing in the data of carrier v<n>, bmc depth 20 from free data registers
$(CHEST_ENGINE_JOBS) formal-chest-engine-cover: formal-chest-engine-%: $(CHEST_ENGINE_PKGS)
	mkdir -p $(CHEST_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/chest && sby -f -d $(CHEST_FORMAL_BUILD)/engine_$* chest_engine.sby $* \
	  > $(CHEST_FORMAL_BUILD)/engine_$*.log 2>&1; rc=$$?; tail -3 $(CHEST_FORMAL_BUILD)/engine_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CHEST_FORMAL_BUILD)/engine_$*.log; then \
	  echo "RESULT $@ PASS"; else echo "RESULT $@ FAIL"; exit 1; fi
