FFT_FORMAL_JOBS := formal-fft-sched-bmc2 formal-fft-sched-bmc4 formal-fft-sched-cover2
FORMAL_JOBS += $(FFT_FORMAL_JOBS)

FFT_FORMAL_BUILD := $(BUILD)/formal/fft

.PHONY: $(FFT_FORMAL_JOBS)

# four carriers at a load of 8/9, bmc2: 32 clocks (three and a half symbol periods) from
# reset at transform length 2, bmc4: 28 clocks at length 4, cover2: every carrier read within 24
$(FFT_FORMAL_JOBS): formal-fft-sched-%:
	mkdir -p $(FFT_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/fft && sby -f -d $(FFT_FORMAL_BUILD)/$* fft_sched.sby $* \
	  > $(FFT_FORMAL_BUILD)/$*.log 2>&1; rc=$$?; tail -3 $(FFT_FORMAL_BUILD)/$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(FFT_FORMAL_BUILD)/$*.log; then \
	  echo "RESULT formal-fft-sched-$* PASS"; else echo "RESULT formal-fft-sched-$* FAIL"; exit 1; fi
