DDC_FORMAL_JOBS := formal-ddc-hb2-v0 formal-ddc-hb2-v1 formal-ddc-hb2-v2 formal-ddc-hb2-v3
FORMAL_JOBS += $(DDC_FORMAL_JOBS)

DDC_FORMAL_BUILD := $(BUILD)/formal/ddc

.PHONY: $(DDC_FORMAL_JOBS)

# shared second halfband, two copies differing in carrier v<n>, bmc depth 96
$(DDC_FORMAL_JOBS): formal-ddc-hb2-%:
	mkdir -p $(DDC_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/ddc && sby -f -d $(DDC_FORMAL_BUILD)/hb2_$* ddc_hb2.sby $* \
	  > $(DDC_FORMAL_BUILD)/hb2_$*.log 2>&1; rc=$$?; tail -3 $(DDC_FORMAL_BUILD)/hb2_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(DDC_FORMAL_BUILD)/hb2_$*.log; then \
	  echo "RESULT formal-ddc-hb2-$* PASS"; else echo "RESULT formal-ddc-hb2-$* FAIL"; exit 1; fi

# the whole unit, two copies differing in every input of carrier v<n>, bmc depth 48, with
# outputs released after 37 clocks of running instead of the settling time; run on their own,
# because reading the two copies alone takes most of the time limit
DDC_WHOLE_JOBS := formal-ddc-whole-v0 formal-ddc-whole-v1 formal-ddc-whole-v2 formal-ddc-whole-v3 \
  formal-ddc-whole-cover
DDC_FORMAL_PKG := $(IW_ROOT)/build/formal/small_ddc/iw_ddc_pkg.sv

.PHONY: $(DDC_WHOLE_JOBS)

$(DDC_FORMAL_PKG): $(IW_ROOT)/rtl/ddc/iw_ddc_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/SettleClocks = Latency + 2 \* (Hb2Taps - 1) + Hb1Taps - 1;/SettleClocks = Latency + 2;/' \
	  $< > $@
	grep -q 'SettleClocks = Latency + 2;' $@

$(DDC_WHOLE_JOBS): formal-ddc-whole-%: $(DDC_FORMAL_PKG)
	mkdir -p $(DDC_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/ddc && sby -f -d $(DDC_FORMAL_BUILD)/whole_$* ddc_whole.sby $* \
	  > $(DDC_FORMAL_BUILD)/whole_$*.log 2>&1; rc=$$?; tail -3 $(DDC_FORMAL_BUILD)/whole_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(DDC_FORMAL_BUILD)/whole_$*.log; then \
	  echo "RESULT $@ PASS"; else echo "RESULT $@ FAIL"; exit 1; fi
