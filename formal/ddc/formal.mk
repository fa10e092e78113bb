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

# the whole unit, two copies differing in every input of carrier v<n>, at reduced size: 4-bit
# input samples, 8-bit halfband words and output samples, four cordic stages, and outputs released
# two clocks after the latency (23 clocks of running) instead of the settling time
DDC_WHOLE_JOBS := formal-ddc-whole-v0 formal-ddc-whole-v1 formal-ddc-whole-v2 formal-ddc-whole-v3
DDC_WHOLE_EXTRA := formal-ddc-whole-cover
FORMAL_JOBS += $(DDC_WHOLE_JOBS)

DDC_SMALL := $(IW_ROOT)/build/formal/small_ddc
DDC_SMALL_PKGS := $(DDC_SMALL)/iw_pkg.sv $(DDC_SMALL)/iw_ddc_coef_pkg.sv $(DDC_SMALL)/iw_ddc_pkg.sv

.PHONY: $(DDC_WHOLE_JOBS) $(DDC_WHOLE_EXTRA)

# Jobs that run side by side build the same reduced packages, so each is written under a
# temporary name and renamed, and no job reads a half-written file.
$(DDC_SMALL)/iw_pkg.sv: $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/FeW = 16;/FeW = 4;/' -e 's/SampleW = 16;/SampleW = 8;/' $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'FeW = 4;' $@ && grep -q 'SampleW = 8;' $@

# the first four rotation angles of the table are kept
$(DDC_SMALL)/iw_ddc_coef_pkg.sv: $(IW_ROOT)/rtl/ddc/iw_ddc_coef_pkg.sv
	mkdir -p $(dir $@)
	awk '/CordicStages = 18;/ { sub(/18/, "4") } \
	  /Atan\[CordicStages\] =/ { inside = 1; count = 0; print; next } \
	  inside && /};/ { inside = 0 } \
	  inside { count++; if (count > 4) next; if (count == 4) sub(/,$$/, "") } { print }' $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'CordicStages = 4;' $@ && test $$(awk '/Atan\[CordicStages\] =/ { inside = 1; next } \
	  inside && /};/ { inside = 0 } inside { count++ } END { print count }' $@) -eq 4

$(DDC_SMALL)/iw_ddc_pkg.sv: $(IW_ROOT)/rtl/ddc/iw_ddc_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/SettleClocks = Latency + 2 \* (Hb2Taps - 1) + Hb1Taps - 1;/SettleClocks = Latency + 2;/' \
	  -e 's/Hb1W = 20;/Hb1W = 8;/' $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'SettleClocks = Latency + 2;' $@ && grep -q 'Hb1W = 8;' $@

$(DDC_WHOLE_JOBS) $(DDC_WHOLE_EXTRA): formal-ddc-whole-%: $(DDC_SMALL_PKGS)
	mkdir -p $(DDC_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/ddc && sby -f -d $(DDC_FORMAL_BUILD)/whole_$* ddc_whole.sby $* \
	  > $(DDC_FORMAL_BUILD)/whole_$*.log 2>&1; rc=$$?; tail -3 $(DDC_FORMAL_BUILD)/whole_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(DDC_FORMAL_BUILD)/whole_$*.log; then \
	  echo "RESULT $@ PASS"; else echo "RESULT $@ FAIL"; exit 1; fi
