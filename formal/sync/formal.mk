SYNC_FORMAL_JOBS := formal-sync-corr-v0 formal-sync-corr-v1 formal-sync-corr-v2 formal-sync-corr-v3
FORMAL_JOBS += $(SYNC_FORMAL_JOBS)

SYNC_FORMAL_BUILD := $(BUILD)/formal/sync
SYNC_FORMAL_PKG := $(IW_ROOT)/build/formal/small_sync/iw_pkg.sv

.PHONY: $(SYNC_FORMAL_JOBS)

# Jobs that run side by side build the same reduced packages, so each is written under a
# temporary name and renamed, and no job reads a half-written file.

# the proof reads a package with 4-point symbols, so the window sums fill within the depth
$(SYNC_FORMAL_PKG): $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/FftN = 1024;/FftN = 4;/' -e 's/FftLog2 = 10;/FftLog2 = 2;/' $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'FftN = 4;' $@ && grep -q 'FftLog2 = 2;' $@

# correlator, two copies differing in carrier v<n>, bmc depth 22
$(SYNC_FORMAL_JOBS): formal-sync-corr-%: $(SYNC_FORMAL_PKG)
	mkdir -p $(SYNC_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/sync && sby -f -d $(SYNC_FORMAL_BUILD)/corr_$* sync_corr.sby $* \
	  > $(SYNC_FORMAL_BUILD)/corr_$*.log 2>&1; rc=$$?; tail -3 $(SYNC_FORMAL_BUILD)/corr_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(SYNC_FORMAL_BUILD)/corr_$*.log; then \
	  echo "RESULT formal-sync-corr-$* PASS"; else echo "RESULT formal-sync-corr-$* FAIL"; exit 1; fi
