COV_BUILD := $(BUILD)/coverage
COV_SIM := $(COV_BUILD)/obj/Viw_top_tb
COV_SNAPSHOT := $(COV_BUILD)/src

# this fragment is read before dv/top, so it lists its own sources
COV_SRC := $(shell find $(IW_ROOT)/rtl $(IW_ROOT)/dv/top -name '*.sv' -o -name '*.svh' -o -name '*.f') \
  $(IW_ROOT)/dv/csr/iw_regs_pkg.sv $(IW_ROOT)/dv/coverage/iw_cover_points.sv

# -O1 with small output files builds in about a minute instead of seven
COV_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -Wno-fatal -O3 \
  --coverage-line --coverage-user --output-split 5000 --output-split-cfuncs 500 \
  -CFLAGS -O1 -j 8 --build-jobs 8

.PHONY: coverage coverage-sim

coverage-sim: $(COV_SIM)

# the build reads a copy of the sources, so that line numbers in the coverage
# data still match the text that exclusions and annotation read after rtl/ moves on
$(COV_SIM): $(COV_SRC)
	rm -rf $(COV_SNAPSHOT) $(COV_BUILD)/obj
	mkdir -p $(COV_SNAPSHOT)/dv/csr
	cp -r $(IW_ROOT)/rtl $(COV_SNAPSHOT)/rtl
	cp -r $(IW_ROOT)/dv/top $(IW_ROOT)/dv/coverage $(COV_SNAPSHOT)/dv/
	cp $(IW_ROOT)/dv/csr/iw_regs_pkg.sv $(COV_SNAPSHOT)/dv/csr/
	IW_ROOT=$(COV_SNAPSHOT) $(VERILATOR) $(COV_VERILATOR_FLAGS) \
	  -f $(COV_SNAPSHOT)/dv/top/iw_top_tb.f \
	  $(COV_SNAPSHOT)/dv/coverage/iw_cover_points.sv --top-module iw_top_tb \
	  -Mdir $(COV_BUILD)/obj -o Viw_top_tb > $(COV_BUILD)/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/build.log; echo "RESULT coverage FAIL build"; exit 1; }

coverage: $(COV_SIM) pyenv
	COV_BUILD=$(COV_BUILD) COV_SIM=$(COV_SIM) COV_SNAPSHOT=$(COV_SNAPSHOT) \
	  $(IW_ROOT)/dv/coverage/run_coverage.sh
