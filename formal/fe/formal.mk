FE_FORMAL_JOBS := formal-fe-unfold formal-fe-exact formal-fe-decay formal-fe-decay-single formal-fe-single
FORMAL_JOBS += $(FE_FORMAL_JOBS)

# the unbounded formal-fe-unfold covers every depth of this one, which runs on its own
FE_FORMAL_EXTRA := formal-fe-unfold-bmc

FE_FORMAL_BUILD := $(BUILD)/formal/fe

.PHONY: $(FE_FORMAL_JOBS) $(FE_FORMAL_EXTRA)

# sby file and task of each job
FE_SBY_formal-fe-unfold := fe_unfold.sby prove
FE_SBY_formal-fe-unfold-bmc := fe_unfold.sby bmc
FE_SBY_formal-fe-exact := fe_exact.sby
FE_SBY_formal-fe-decay := fe_decay.sby
FE_SBY_formal-fe-decay-single := fe_decay_single.sby
FE_SBY_formal-fe-single := fe_single.sby

$(FE_FORMAL_JOBS) $(FE_FORMAL_EXTRA): formal-fe-%:
	mkdir -p $(FE_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/fe && sby -f -d $(FE_FORMAL_BUILD)/$* $(FE_SBY_$@) \
	  > $(FE_FORMAL_BUILD)/$*.log 2>&1; rc=$$?; tail -3 $(FE_FORMAL_BUILD)/$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(FE_FORMAL_BUILD)/$*.log; then \
	  echo "RESULT $@ PASS"; else echo "RESULT $@ FAIL"; exit 1; fi
