FFT_FORMAL_JOBS := formal-fft-sched-bmc8 formal-fft-sched-bmc16 formal-fft-sched-cover8
FORMAL_JOBS += $(FFT_FORMAL_JOBS)

FFT_FORMAL_BUILD := $(BUILD)/fft/formal

.PHONY: $(FFT_FORMAL_JOBS)

# bmc8: 64 clocks from reset at length 8, bmc16: 80 clocks at 16, cover8: every carrier read within 40
$(FFT_FORMAL_JOBS): formal-fft-sched-%:
	mkdir -p $(FFT_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/fft && sby -f -d $(FFT_FORMAL_BUILD)/$* fft_sched.sby $* \
	  > $(FFT_FORMAL_BUILD)/$*.log 2>&1; rc=$$?; tail -3 $(FFT_FORMAL_BUILD)/$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(FFT_FORMAL_BUILD)/$*.log; then \
	  echo "RESULT formal-fft-sched-$* PASS"; else echo "RESULT formal-fft-sched-$* FAIL"; exit 1; fi
