FFT_TESTS := test-fft-transform test-fft-sched test-fft-shift test-fft-restart test-fft-drop
UNIT_TESTS += $(FFT_TESTS) $(addsuffix -unwritten,$(FFT_TESTS))
RAM_UNWRITTEN_TESTS += $(FFT_TESTS)

FFT_BUILD := $(BUILD)/fft
FFT_SEED ?= $(SEED)
FFT_SIM := $(FFT_BUILD)/obj/Vtb_fft

.PHONY: $(FFT_TESTS)

$(FFT_SIM): $(IW_ROOT)/dv/fft/tb_fft.sv $(wildcard $(IW_ROOT)/rtl/fft/*.sv) $(IW_ROOT)/rtl/fft/iw_fft.f \
  $(IW_ROOT)/rtl/iw_ram_1p.sv $(IW_ROOT)/rtl/iw_ram_2p.sv
	mkdir -p $(FFT_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  $(RAM_CHECK) -Mdir $(FFT_BUILD)/obj --top-module tb_fft -j 8 -O3 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv $(IW_ROOT)/rtl/iw_ram_2p.sv \
	  -f $(IW_ROOT)/rtl/fft/iw_fft.f $(IW_ROOT)/dv/fft/tb_fft.sv \
	  > $(FFT_BUILD)/build.log 2>&1 || (tail -40 $(FFT_BUILD)/build.log; exit 1)

$(FFT_TESTS): test-fft-%: $(FFT_SIM)
	$(PY) $(IW_ROOT)/dv/fft/fft_case.py --scenario $* --sim $(FFT_SIM) \
	  --work $(FFT_BUILD)/$*$(RAM_SUFFIX) --seed $(FFT_SEED) $(addprefix --plusarg=,$(RAM_PLUSARG))
	@$(call ram_lines,$(FFT_BUILD)/$*$(RAM_SUFFIX)/sim.log,fft-$*)

UNIT_TESTS += test-fft-sched-props

FFT_PROPS_SIM := $(FFT_BUILD)/props/Vtb_fft_sched

.PHONY: test-fft-sched-props

$(FFT_PROPS_SIM): $(IW_ROOT)/dv/fft/tb_fft_sched.sv $(IW_ROOT)/rtl/fft/iw_fft_sched.sv \
                  $(IW_ROOT)/formal/fft/iw_fft_sched_check.sv
	mkdir -p $(FFT_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(FFT_BUILD)/props --top-module tb_fft_sched -j 8 -O3 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/fft/iw_fft_sched.sv \
	  $(IW_ROOT)/formal/fft/iw_fft_sched_check.sv $(IW_ROOT)/dv/fft/tb_fft_sched.sv \
	  > $(FFT_BUILD)/props_build.log 2>&1 || (tail -40 $(FFT_BUILD)/props_build.log; exit 1)

test-fft-sched-props: $(FFT_PROPS_SIM)
	cd $(FFT_BUILD) && $(FFT_PROPS_SIM) +verilator+rand+reset+2 +verilator+seed+$(FFT_SEED) \
	  > props_run.log 2>&1; rc=$$?; grep -E '^(RESULT|MEASURED)|Error|error' props_run.log; \
	  test $$rc -eq 0 && grep -q '^RESULT fft-sched-props PASS' props_run.log \
	  && ! grep -q -E 'FAIL|%Error' props_run.log
