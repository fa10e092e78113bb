FFT_FORMAL_JOBS := formal-fft-sched-bmc4 formal-fft-sched-bmc8 formal-fft-sched-cover4
FORMAL_JOBS += $(FFT_FORMAL_JOBS)

FFT_FORMAL_BUILD := $(BUILD)/formal/fft

.PHONY: $(FFT_FORMAL_JOBS)

# four carriers at a load of 8/9, bmc4: 40 clocks from reset at length 4, bmc8: 48 clocks at
# length 8, cover4: every carrier read within 24 clocks at length 4
$(FFT_FORMAL_JOBS): formal-fft-sched-%:
	mkdir -p $(FFT_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/fft && sby -f -d $(FFT_FORMAL_BUILD)/$* fft_sched.sby $* \
	  > $(FFT_FORMAL_BUILD)/$*.log 2>&1; rc=$$?; tail -3 $(FFT_FORMAL_BUILD)/$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(FFT_FORMAL_BUILD)/$*.log; then \
	  echo "RESULT formal-fft-sched-$* PASS"; else echo "RESULT formal-fft-sched-$* FAIL"; exit 1; fi
