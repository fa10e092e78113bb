TOP_BUILD := $(BUILD)/top
TOP_SIM := $(TOP_BUILD)/obj/Viw_top_tb
TOP_RUN := $(IW_ROOT)/dv/top/run_case.sh
TOP_GROUP := $(IW_ROOT)/dv/top/run_group.sh
export TOP_BUILD TOP_SIM

# each case of the list as a stream case, failing after the last if any failed
define run_cases
rc=0; for x in $(3); do $(TOP_RUN) $(1)$$x $(2)$$x stream yes || rc=1; done; exit $$rc
endef

# frame count of the aligned four-carrier run in CI
ALIGNED_FRAMES ?= 8

# random seeds; the CI group covers N_D from 4 to 60, aligned starts, restart and retune, clock
# offsets with and without noise, and stalls within and beyond the specified pattern. N_D = 252
# takes a frame of over a million clocks, so only seeds 21 and 30 of the longer list hold it
RANDOM_SEEDS_CI ?= 69 6 42 186 77 144 115 80
RANDOM_SEEDS_MORE ?= 2 19 21 30 32 38 53 59 68 80 89 94 96 106 115 144 151 170 182 183 191

TOP_TB_SRC := $(wildcard $(IW_ROOT)/dv/top/*.sv $(IW_ROOT)/dv/top/*.svh $(IW_ROOT)/dv/top/*.f) \
  $(IW_ROOT)/dv/csr/iw_regs_pkg.sv
TOP_RTL_SRC := $(shell find $(IW_ROOT)/rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

TOP_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -Wno-fatal -O3 $(RAM_CHECK) \
  -CFLAGS -O2 -j 8 --build-jobs 8

TOP_TESTS += test-top-one-carrier test-top-snr30 test-top-four-aligned test-top-random-stall \
  test-top-reset test-top-regs test-top-retune test-top-overflow test-top-restart \
  test-top-offsets test-top-offsets-fractional test-top-sco test-top-slip-on-r \
  test-top-sco-floor test-top-sco-100 \
  test-top-64-frames test-top-random test-top-restart-clock test-top-cfg-err \
  test-top-r-back-to-back test-top-fe-corners test-top-residual test-top-set3-flat \
  test-top-window-step test-top-late-detection test-top-reacquire test-top-cfg-err-disable \
  test-model-detect test-top-interp-sets test-top-first-symbols test-top-sco-sets \
  test-top-echo-ends test-top-spacing test-top-random-seed6-sco test-top-fft-drop test-top-phase

# the aligned four-carrier cases again with words not written since reset read as poison
RAM_UNWRITTEN_TESTS += test-top-four-aligned test-top-64-frames
TOP_TESTS += test-top-four-aligned-unwritten test-top-64-frames-unwritten

# per-carrier noise variance and reliability against the double-precision receiver; the sweep in
# CI holds one corner per level and per converter noise, the grid runs outside CI
TOP_TESTS += test-top-noise-var test-top-noise-sweep
NOISE_SWEEP_CI := minus12_lsb3 minus18_lsb1 minus24_lsb1 minus12_lsb0
NOISE_SWEEP_MORE := minus24_lsb3 minus24_lsb1 minus24_lsb0 minus18_lsb3 minus18_lsb1 minus18_lsb0 \
  minus12_lsb3 minus12_lsb1 minus12_lsb0

.PHONY: test-top-noise-var test-top-noise-sweep test-top-noise-sweep-more

test-top-noise-var: $(TOP_SIM) pyenv
	$(TOP_RUN) noise-var top_noise_var stream yes

# each case's output is kept in its log, and the noise lines of all cases are repeated at the end
define run_noise_group
mkdir -p $(TOP_BUILD); rc=0; for name in $(1); do \
  $(TOP_RUN) noise-$$name top_noise_$$name stream yes > $(TOP_BUILD)/noise-$$name.log 2>&1 || rc=1; \
  cat $(TOP_BUILD)/noise-$$name.log; done; \
for name in $(1); do grep -E '^(MEASURED (noise_var|reliability) |RESULT noise-)' \
  $(TOP_BUILD)/noise-$$name.log; done; exit $$rc
endef

test-top-noise-sweep: $(TOP_SIM) pyenv
	$(call run_noise_group,$(NOISE_SWEEP_CI))

test-top-noise-sweep-more: $(TOP_SIM) pyenv
	$(call run_noise_group,$(NOISE_SWEEP_MORE))

.PHONY: test-top-fft-drop top-sim test-top-one-carrier test-top-snr30 test-top-four-aligned test-top-64-frames \
  test-top-random-stall \
  test-top-reset test-top-regs test-top-retune test-top-overflow test-top-restart \
  test-top-offsets test-top-offsets-fractional test-top-sco test-top-slip-on-r \
  test-top-sco-floor test-top-sco-100 test-top-sco-long \
  test-top-random test-top-random-more test-top-random-reduced test-top-restart-clock \
  test-top-cfg-err test-top-r-back-to-back test-top-fe-corners test-top-residual test-top-set3-flat \
  test-top-window-step test-top-late-detection test-top-reacquire test-top-cfg-err-disable \
  test-model-detect test-top-interp-sets test-top-first-symbols test-top-sco-sets \
  test-top-echo-ends test-top-spacing test-top-random-seed6-sco test-top-phase

top-sim: $(TOP_SIM)

$(TOP_SIM): $(TOP_TB_SRC) $(TOP_RTL_SRC)
	mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) -f $(IW_ROOT)/dv/top/iw_top_tb.f --top-module iw_top_tb \
	  -Mdir $(TOP_BUILD)/obj -o Viw_top_tb > $(TOP_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/build.log; echo "RESULT top-sim FAIL build"; exit 1; }

test-top-one-carrier: $(TOP_SIM) pyenv
	$(TOP_RUN) one-carrier top_one_carrier stream yes

test-top-snr30: $(TOP_SIM) pyenv
	$(TOP_RUN) snr30 top_one_carrier_snr30 stream yes

test-top-four-aligned: $(TOP_SIM) pyenv
	FRAMES=$(ALIGNED_FRAMES) $(TOP_RUN) four-aligned top_four_carriers_aligned stream yes

test-top-64-frames: $(TOP_SIM) pyenv
	FRAMES=64 $(TOP_RUN) 64-frames top_four_carriers_aligned stream yes

test-top-random-stall: $(TOP_SIM) pyenv
	FRAMES=4 $(TOP_RUN) random-stall top_four_carriers_aligned stream yes +stall=random

test-top-overflow: $(TOP_SIM) pyenv
	$(TOP_RUN) overflow top_overflow stream yes

test-top-retune: $(TOP_SIM) pyenv
	$(TOP_RUN) retune top_retune stream yes

test-top-offsets: $(TOP_SIM) pyenv
	$(TOP_RUN) offsets top_offsets stream yes

test-top-offsets-fractional: $(TOP_SIM) pyenv
	$(TOP_RUN) offsets-fractional top_offsets_fractional stream yes

test-top-sco: $(TOP_SIM) pyenv
	$(TOP_RUN) sco top_sco stream yes

test-top-slip-on-r: $(TOP_SIM) pyenv
	$(TOP_RUN) slip-on-r top_slip_on_r stream yes

# the four interpolation sets on flat channels against the noiseless target
test-top-interp-sets: $(TOP_SIM) pyenv
	$(TOP_RUN) interp-sets top_interp_sets stream yes

# the sampling-offset cases judged against the receiver with exact timing and channel
test-top-sco-floor: $(TOP_SIM) pyenv
	rc=0; $(TOP_RUN) sco-floor top_sco_floor stream yes || rc=1; \
	  $(TOP_RUN) slip-on-r-floor top_slip_on_r_floor stream yes || rc=1; exit $$rc

# one carrier at +50 and -50 ppm with noise; the vectors are written in chunks, and the report
# prints the EVM and the output timing drift per block of 100 frames
LONG_ENV := PYTHONPATH=$(IW_ROOT)/dv/model

define run_long
( rm -rf $(TOP_BUILD)/$(1) && mkdir -p $(TOP_BUILD)/$(1) \
  && $(LONG_ENV) $(PY) -m iwmodel.longrun gen --case $(IW_ROOT)/dv/tests/cases/$(2).json \
     --dir $(TOP_BUILD)/$(1) --frames $(3) \
  && { $(TOP_SIM) +test=stream +dir=$(TOP_BUILD)/$(1) +verilator+rand+reset+2 \
       +verilator+seed+$(SEED) > $(TOP_BUILD)/$(1)/sim.log 2>&1; sim_rc=$$?; \
       grep -E '^(RESULT|MEASURED)' $(TOP_BUILD)/$(1)/sim.log; \
       test $$sim_rc -eq 0 && grep -q '^RESULT tb .* PASS' $(TOP_BUILD)/$(1)/sim.log; } \
  && $(LONG_ENV) $(PY) -m iwmodel.longrun report --case $(IW_ROOT)/dv/tests/cases/$(2).json \
     --dir $(TOP_BUILD)/$(1) --frames $(3) \
  && echo "RESULT $(1) PASS" ) || { echo "RESULT $(1) FAIL"; rc=1; }
endef

test-top-sco-100: $(TOP_SIM) pyenv
	rc=0; $(call run_long,sco-100-plus,top_sco_long_plus,100); \
	  $(call run_long,sco-100-minus,top_sco_long_minus,100); exit $$rc

test-top-sco-long: $(TOP_SIM) pyenv
	rc=0; $(call run_long,sco-long-plus,top_sco_long_plus,1000); \
	  $(call run_long,sco-long-minus,top_sco_long_minus,1000); exit $$rc

test-top-reset: $(TOP_SIM) pyenv
	FRAMES=5 $(TOP_RUN) reset top_one_carrier reset no

test-top-restart: $(TOP_SIM) pyenv
	FRAMES=8 $(TOP_RUN) restart top_four_carriers_aligned restart no +stall=none

test-top-regs: $(TOP_SIM)
	$(TOP_RUN) regs none regs no

test-top-random: $(TOP_SIM) pyenv
	$(TOP_GROUP) random randcase $(RANDOM_SEEDS_CI)

test-top-random-more: $(TOP_SIM) pyenv
	$(TOP_GROUP) random-more randcase $(RANDOM_SEEDS_MORE)

# random seeds cut down to the carriers that show their EVM misses, outside make test
RANDOM_REDUCED := seed69_set3 seed6_pair seed186_three seed59_restart seed6_sco

test-top-random-reduced: $(TOP_SIM) pyenv
	$(call run_cases,random-,top_random_,$(RANDOM_REDUCED))

# the noiseless two-ray carrier of seed 6 with a clock offset, alone and over one frame
test-top-random-seed6-sco: $(TOP_SIM) pyenv
	$(TOP_RUN) random-seed6-sco top_random_seed6_sco stream yes

test-top-restart-clock: $(TOP_SIM) pyenv
	$(TOP_RUN) restart-clock top_restart_clock restart_clock no +stall=none

# one carrier with D4 of frame 1 dropped at the transform by holding the transform input
test-top-fft-drop: $(TOP_SIM) pyenv
	$(TOP_RUN) fft-drop top_fft_drop fft_drop no +stall=none +stale_gaps +drop_carrier=0 \
	  +drop_frame=1 +drop_index=4

test-top-cfg-err: $(TOP_SIM) pyenv
	$(TOP_RUN) cfg-err top_cfg_err cfg_err no

test-top-set3-flat: $(TOP_SIM) pyenv
	$(TOP_RUN) set3-flat top_set3_flat stream yes

test-top-window-step: $(TOP_SIM) pyenv
	$(TOP_RUN) window-step top_window_step stream yes

test-top-late-detection: $(TOP_SIM) pyenv
	$(TOP_RUN) late-detection top_late_detection stream yes

test-top-reacquire: $(TOP_SIM) pyenv
	$(TOP_RUN) reacquire top_reacquire stream yes

# the detection rule of the synchronization chapter in double precision, without the design
test-model-detect: pyenv
	PYTHONPATH=$(IW_ROOT)/dv/model $(PY) -m iwmodel.detect

test-top-cfg-err-disable: $(TOP_SIM) pyenv
	$(TOP_RUN) cfg-err-disable top_cfg_err cfg_err_disable no

test-top-r-back-to-back: $(TOP_SIM) pyenv
	$(TOP_RUN) r-back-to-back top_r_back_to_back stream yes

test-top-fe-corners: $(TOP_SIM) pyenv
	$(TOP_GROUP) fe-corners corners edges

test-top-residual: $(TOP_SIM) pyenv
	$(TOP_GROUP) residual corners residual

# two-ray carriers whose first S is sent late or early, every data symbol from D0 on held to the
# noiseless target
test-top-first-symbols: $(TOP_SIM) pyenv
	$(TOP_RUN) first-symbols top_first_symbols stream yes

# interpolation sets 0, 2 and 3 at +50 and -50 ppm against the receiver with exact timing
test-top-sco-sets: $(TOP_SIM) pyenv
	$(call run_cases,sco-set,top_sco_set,0 2 3)

# one echo at the end of each interpolation set's delay range, noiseless
test-top-echo-ends: $(TOP_SIM) pyenv
	$(TOP_RUN) echo-ends top_echo_ends stream yes

# two noiseless carriers at the least centre spacing of the DDC chapter
test-top-spacing: $(TOP_SIM) pyenv
	$(TOP_RUN) spacing top_spacing stream yes

# sample instants of each carrier's stream against the interface chapter
PHASE_SIM := $(TOP_BUILD)/phase/obj/Viw_phase_tb

$(PHASE_SIM): $(IW_ROOT)/dv/top/iw_phase_tb.sv $(TOP_RTL_SRC)
	mkdir -p $(TOP_BUILD)/phase
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) -f $(IW_ROOT)/rtl/iw_ofdm_rx.f $(IW_ROOT)/dv/top/iw_phase_tb.sv \
	  --top-module iw_phase_tb -Mdir $(TOP_BUILD)/phase/obj -o Viw_phase_tb > $(TOP_BUILD)/phase/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/phase/build.log; echo "RESULT test-top-phase FAIL build"; exit 1; }

test-top-phase: $(PHASE_SIM) pyenv
	$(PY) $(IW_ROOT)/dv/top/phase_check.py --sim $(PHASE_SIM) --work $(TOP_BUILD)/phase/run

# one carrier silent for whole frames; from the second frame after the return on its symbols must
# be right again, or the carrier must lose lock and acquire again, as the check rule decides
FADE_OFFSET_SEED ?= 3

test-top-fade-a: $(TOP_SIM) pyenv
	$(TOP_RUN) fade-a top_fade_a stream yes

test-top-fade-b: $(TOP_SIM) pyenv
	$(TOP_RUN) fade-b top_fade_b stream yes

test-top-fade-c: $(TOP_SIM) pyenv
	$(TOP_RUN) fade-c top_fade_c stream yes

# case c at four carrier offsets drawn from -4 to +4 spacings
test-top-fade-c-offsets: $(TOP_SIM) pyenv
	$(TOP_GROUP) fade-c-offsets fade --case $(IW_ROOT)/dv/tests/cases/top_fade_c.json \
	  --seed $(FADE_OFFSET_SEED) --count 4

test-top-fade-long: $(TOP_SIM) pyenv
	$(TOP_RUN) fade-long top_fade_long stream yes

# test-top-fade-a silent for one frame length from sample 576 of the S of frame 1, so that S and R
# of frame 1 and S of frame 2 fail, at FAIL_LIMIT 3 and 4
test-top-fade-mid-s: $(TOP_SIM) pyenv
	$(call run_cases,fade-mid-s-limit,top_fade_mid_s_limit,3 4)

# D8, and D8 to D10, of frame 2 silent, noiseless and with 2 LSB RMS of converter noise; every data
# symbol from frame 3 on and NOISE_VAR after the fade against its value before it
FADE_SHORT := d8 d8_d10 d8_noise d8_d10_noise

test-top-fade-short: $(TOP_SIM) pyenv
	$(call run_cases,fade-short-,top_fade_short_,$(FADE_SHORT))

.PHONY: test-top-fade-a test-top-fade-b test-top-fade-c test-top-fade-c-offsets test-top-fade-long \
  test-top-fade-mid-s test-top-fade-short
TOP_TESTS += test-top-fade-a test-top-fade-b test-top-fade-c test-top-fade-c-offsets test-top-fade-long \
  test-top-fade-mid-s test-top-fade-short
