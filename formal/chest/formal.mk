CHEST_FORMAL_JOBS := formal-chest-write-v0 formal-chest-write-v1 formal-chest-write-v2 \
  formal-chest-write-v3
FORMAL_JOBS += $(CHEST_FORMAL_JOBS)

CHEST_FORMAL_BUILD := $(BUILD)/formal/chest

.PHONY: $(CHEST_FORMAL_JOBS)

# write side, two copies differing in the bins of carrier v<n>, bmc depth 48
$(CHEST_FORMAL_JOBS): formal-chest-write-%:
	mkdir -p $(CHEST_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/chest && sby -f -d $(CHEST_FORMAL_BUILD)/write_$* chest_write.sby $* \
	  > $(CHEST_FORMAL_BUILD)/write_$*.log 2>&1; rc=$$?; tail -3 $(CHEST_FORMAL_BUILD)/write_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CHEST_FORMAL_BUILD)/write_$*.log; then \
	  echo "RESULT formal-chest-write-$* PASS"; else echo "RESULT formal-chest-write-$* FAIL"; exit 1; fi
