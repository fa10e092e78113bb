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
