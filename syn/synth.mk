# synthesis and layout trials, run outside CI

SYN_BUILD := $(BUILD)/syn
PNR_BUILD := $(BUILD)/pnr
PNR_LIST ?= $(IW_ROOT)/syn/layouts.txt
PNR_JOBS ?= 2

SYN_ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(IW_ROOT)/syn/config.mk WORK_HOME=$(SYN_BUILD)/orfs FLOW_VARIANT=full

# One layout of the list is named by PNR_LAYOUT. A trial of a new top gives PNR_UNIT and, for a
# module below the unit, PNR_TOP and the parameters that the unit sets on it (PNR_PARAMS, as
# "name value ..."). Such a layout is named after the top without its prefix unless PNR_NAME
# gives another.
PNR_LAYOUT ?=
PNR_UNIT ?=
PNR_TOP ?= $(if $(PNR_UNIT),iw_$(PNR_UNIT))
PNR_PARAMS ?=
PNR_NAME ?= $(patsubst iw_%,%,$(PNR_TOP))
ifneq ($(PNR_LAYOUT),)
ifneq ($(filter pnr-layout pnr-report pnr-floorplan,$(MAKECMDGOALS)),)
pnr_line := $(shell python3 $(IW_ROOT)/syn/pnr_layouts.py line $(PNR_LIST) $(PNR_LAYOUT))
override PNR_NAME := $(word 1,$(pnr_line))
override PNR_UNIT := $(word 2,$(pnr_line))
override PNR_TOP := $(word 3,$(pnr_line))
override PNR_PARAMS := $(wordlist 4,$(words $(pnr_line)),$(pnr_line))
endif
endif
PNR_CORES ?= $(shell nproc)
PNR_DIR = $(PNR_BUILD)/$(PNR_NAME)
PNR_SRC = $(PNR_DIR)/src
PNR_RESULTS = $(PNR_BUILD)/orfs/results/ihp-sg13g2/$(PNR_TOP)/$(PNR_NAME)
PNR_ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(IW_ROOT)/syn/config.mk WORK_HOME=$(PNR_BUILD)/orfs FLOW_VARIANT=$(PNR_NAME) \
  IW_TOP=$(PNR_TOP) IW_SRC=$(PNR_SRC) VERILOG_TOP_PARAMS='$(PNR_PARAMS)' NUM_CORES=$(PNR_CORES)

.PHONY: synth sram-check flow-home

flow-home:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  (echo "RESULT synth FAIL FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1)
	@test -d "$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram" || \
	  (echo "RESULT synth FAIL no sg13g2_sram under PDK_ROOT"; exit 1)

# Runs syn/timing.tcl on a flow result and prints its MEASURED and RESULT lines. A crash, a
# missing figure or a failing path fails the target. Arguments: flow command, stage, report, log,
# name of the result.
iw_timing = IW_REPORT=$(3) IW_STAGE=$(2) $(1) RUN_SCRIPT=$(IW_ROOT)/syn/timing.tcl run > $(4) 2>&1; \
  status=$$?; grep -E '^(MEASURED|RESULT) ' $(4); \
  if [ $$status != 0 ] || ! grep -q '^RESULT .* PASS' $(4); then \
    grep -q '^RESULT ' $(4) || tail -20 $(4); echo "RESULT $(5) FAIL timing"; exit 1; \
  fi

# Full design, bottom up: every unit is synthesized alone with its default parameters (the netlist
# of make synth-unit, reused while the hash of its inputs matches), the top's own logic with the
# units as black boxes, and the linked netlist is timed whole.
SYN_TOP_ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(IW_ROOT)/syn/config.mk WORK_HOME=$(SYN_BUILD)/top/orfs FLOW_VARIANT=top \
  SYNTH_HIERARCHICAL=0 SYNTH_CANONICALIZE_TCL=$(IW_ROOT)/syn/blackbox.tcl \
  SYNTH_BLACKBOXES='$(foreach unit,$(IW_UNITS),iw_$(unit))'
SYN_TOP_RESULTS = $(SYN_BUILD)/top/orfs/results/ihp-sg13g2/iw_ofdm_rx/top
SYN_FULL_RESULTS = $(SYN_BUILD)/orfs/results/ihp-sg13g2/iw_ofdm_rx/full
SYN_FULL_ORFS = $(SYN_ORFS) SYNTH_NETLIST_FILES=$(SYN_BUILD)/iw_ofdm_rx_linked.v
IW_UNITS = fe ddc sync fft chest eq csr
syn_unit_results = $(SYN_BUILD)/unit_$(1)/orfs/results/ihp-sg13g2/iw_$(1)/$(1)

synth: flow-home
	@$(MAKE) --no-print-directory elab || { echo "RESULT synth FAIL elaboration or storage in flops"; exit 1; }
	mkdir -p $(SYN_BUILD)/inputs
	@for unit in $(IW_UNITS); do \
	  dir=$(SYN_BUILD)/unit_$$unit; \
	  python3 $(IW_ROOT)/syn/units.py flist $(IW_ROOT)/rtl/iw_ofdm_rx.f $$unit \
	    > $(SYN_BUILD)/inputs/$$unit.f || exit 1; \
	  python3 $(IW_ROOT)/syn/units.py hash --src $(IW_ROOT) --flist $(SYN_BUILD)/inputs/$$unit.f \
	    --top iw_$$unit > $(SYN_BUILD)/inputs/$$unit.sha256 || exit 1; \
	  if [ -f $$dir/inputs.sha256 ] && [ -f $$dir/orfs/results/ihp-sg13g2/iw_$$unit/$$unit/1_2_yosys.v ] \
	      && cmp -s $$dir/inputs.sha256 $(SYN_BUILD)/inputs/$$unit.sha256; then \
	    echo "MEASURED synth unit iw_$$unit reused, inputs $$(cut -c1-12 $$dir/inputs.sha256)"; \
	  else \
	    echo "MEASURED synth unit iw_$$unit synthesized, inputs $$(cut -c1-12 $(SYN_BUILD)/inputs/$$unit.sha256)"; \
	    $(MAKE) --no-print-directory synth-unit-netlist SYN_UNIT=$$unit SYN_TOP=iw_$$unit SYN_PARAMS= \
	      SYN_NAME=$$unit || { echo "RESULT synth FAIL unit iw_$$unit"; exit 1; }; \
	    cmp -s $$dir/inputs.sha256 $(SYN_BUILD)/inputs/$$unit.sha256 || \
	      { echo "RESULT synth FAIL iw_$$unit changed while it was synthesized"; exit 1; }; \
	  fi; \
	  python3 $(IW_ROOT)/syn/units.py usage $$dir/yosys.time "synth unit iw_$$unit synthesis" || exit 1; \
	done
	rm -rf $(SYN_BUILD)/top
	mkdir -p $(SYN_BUILD)/top
	/usr/bin/time -v -o $(SYN_BUILD)/top/yosys.time $(SYN_TOP_ORFS) $(SYN_TOP_RESULTS)/1_2_yosys.v \
	  > $(SYN_BUILD)/top.log 2>&1 || \
	  (grep -E '^(MEASURED|RESULT|ERROR)' $(SYN_BUILD)/top.log; tail -20 $(SYN_BUILD)/top.log; \
	   echo "RESULT synth FAIL yosys on the top with black-box units"; exit 1)
	@grep -E '^(MEASURED|RESULT)' $(SYN_BUILD)/top.log
	@python3 $(IW_ROOT)/syn/units.py usage $(SYN_BUILD)/top/yosys.time "synth top own logic synthesis"
	python3 $(IW_ROOT)/syn/ram_check.py --storage $(BUILD)/elab/storage.json $(SYN_TOP_RESULTS)/mem.json \
	  $(foreach unit,$(IW_UNITS),$(call syn_unit_results,$(unit))/mem.json)
	python3 $(IW_ROOT)/syn/units.py link $(SYN_BUILD)/iw_ofdm_rx_linked.v $(SYN_TOP_RESULTS)/1_2_yosys.v \
	  $(foreach unit,$(IW_UNITS),$(call syn_unit_results,$(unit))/1_2_yosys.v)
	rm -rf $(SYN_FULL_RESULTS)
	/usr/bin/time -v -o $(SYN_BUILD)/link.time $(SYN_FULL_ORFS) synth > $(SYN_BUILD)/synth.log 2>&1 || \
	  (tail -40 $(SYN_BUILD)/synth.log; echo "RESULT synth FAIL openroad did not link the netlists"; exit 1)
	@python3 $(IW_ROOT)/syn/units.py usage $(SYN_BUILD)/link.time "synth link and database"
	@$(MAKE) --no-print-directory synth-timing

# the timing of make synth again, on the linked database that it left
.PHONY: synth-timing
synth-timing: flow-home
	@test -f $(SYN_FULL_RESULTS)/1_synth.odb || \
	  (echo "RESULT synth FAIL no linked database in $(SYN_FULL_RESULTS)"; exit 1)
	@IW_REPORT=$(SYN_BUILD)/synth_report.txt IW_STAGE=synth /usr/bin/time -v -o $(SYN_BUILD)/timing.time \
	  $(SYN_ORFS) RUN_SCRIPT=$(IW_ROOT)/syn/timing.tcl run > $(SYN_BUILD)/timing.log 2>&1; \
	  status=$$?; grep -E '^(MEASURED|RESULT) ' $(SYN_BUILD)/timing.log; \
	  python3 $(IW_ROOT)/syn/units.py usage $(SYN_BUILD)/timing.time "synth timing" || status=1; \
	  if [ $$status != 0 ] || ! grep -q '^RESULT .* PASS' $(SYN_BUILD)/timing.log; then \
	    grep -q '^RESULT ' $(SYN_BUILD)/timing.log || tail -20 $(SYN_BUILD)/timing.log; \
	    echo "RESULT synth FAIL timing"; exit 1; \
	  fi

# Every layout of the list, or those of PNR_UNIT, or the one of PNR_LAYOUT, runs PNR_JOBS at a
# time with its share of the cores. All of them run, and the target passes only if each passes.
.PHONY: pnr pnr-layout pnr-name pnr-src pnr-floorplan pnr-report
pnr: flow-home
	@mkdir -p $(PNR_BUILD)
	@python3 $(IW_ROOT)/syn/pnr_layouts.py run $(PNR_LIST) --unit '$(PNR_UNIT)' --layout '$(PNR_LAYOUT)' \
	  --jobs '$(PNR_JOBS)' --units '$(IW_UNITS)' --logs $(PNR_BUILD) --make '$(MAKE)'

pnr_missing = $(if $(PNR_LAYOUT),no layout $(PNR_LAYOUT) in $(PNR_LIST),neither PNR_LAYOUT nor PNR_UNIT given)
pnr-name:
	@test -n "$(PNR_TOP)" || (echo "RESULT pnr-$(or $(PNR_LAYOUT),layout) FAIL $(pnr_missing)"; exit 1)
	@test -n "$(filter $(PNR_UNIT),$(IW_UNITS))" || \
	  (echo "RESULT pnr-$(PNR_NAME) FAIL PNR_UNIT=$(PNR_UNIT) is not a unit"; exit 1)

# The flow reads the unit's own file list from a snapshot of rtl/, so that edits made while a
# layout runs do not restart it from synthesis. A finished layout is reused while the hash of its
# inputs matches, and the hash is written only once the flow has finished. PNR_FRESH=1 lays it out
# again. The flow runs on a line of its own, because make runs every line that calls make even
# under -n, and the snapshot must not be taken then.
# The settings of syn/config.mk that the command line or the environment can override are hashed
# with where they came from, and so are the other variables of the command line (but the layout's
# own PNR_ ones and BUILD) and the flow's variables in the environment. The syn/ files and the flow are read live, so the hash is taken again
# once the flow has finished, and a layout whose inputs changed while it ran is not recorded.
PNR_SETTINGS = CORE_UTILIZATION PLACE_DENSITY HOLD_SLACK_MARGIN SETUP_SLACK_MARGIN MACRO_PLACE_HALO \
  TNS_END_PERCENT
pnr_hash = python3 $(IW_ROOT)/syn/units.py layout-hash --src $(1) --flist $(2) --unit $(PNR_UNIT) \
  --top $(PNR_TOP) --params '$(PNR_PARAMS)' \
  --settings '$(foreach v,$(PNR_SETTINGS),$(v)=$(origin $(v)):$($(v)))' \
  --command-vars '$(filter-out PNR_% BUILD=%,$(-*-command-variables-*-))'

pnr-layout: pnr-name flow-home
	@mkdir -p $(PNR_DIR) && rm -f $(PNR_DIR)/run
	@python3 $(IW_ROOT)/syn/units.py flist $(IW_ROOT)/rtl/iw_ofdm_rx.f $(PNR_UNIT) > $(PNR_DIR)/current.f && \
	  $(call pnr_hash,$(IW_ROOT),$(PNR_DIR)/current.f) > $(PNR_DIR)/current.sha256 || \
	  (echo "RESULT pnr-$(PNR_NAME) FAIL no hash of the inputs"; exit 1)
	@if [ "$(PNR_FRESH)" != 1 ] && [ -f $(PNR_RESULTS)/6_final.odb ] && \
	    cmp -s $(PNR_DIR)/inputs.sha256 $(PNR_DIR)/current.sha256; then \
	  echo "MEASURED pnr layout $(PNR_NAME) reused, inputs $$(cut -c1-12 $(PNR_DIR)/inputs.sha256)"; \
	else \
	  rm -rf $(PNR_SRC) $(PNR_DIR)/inputs.sha256 $(PNR_BUILD)/orfs/*/ihp-sg13g2/$(PNR_TOP)/$(PNR_NAME); \
	  mkdir -p $(PNR_SRC) && cp -r $(IW_ROOT)/rtl $(PNR_SRC)/ && \
	  python3 $(IW_ROOT)/syn/units.py flist $(PNR_SRC)/rtl/iw_ofdm_rx.f $(PNR_UNIT) > $(PNR_SRC)/unit.f && \
	  $(call pnr_hash,$(PNR_SRC),$(PNR_SRC)/unit.f) > $(PNR_DIR)/inputs.pending || \
	  { echo "RESULT pnr-$(PNR_NAME) FAIL no snapshot of rtl/"; exit 1; }; \
	  echo "MEASURED pnr layout $(PNR_NAME) laid out, inputs $$(cut -c1-12 $(PNR_DIR)/inputs.pending)," \
	    "$(PNR_CORES) cores"; \
	  touch $(PNR_DIR)/run; \
	fi
	@if [ -f $(PNR_DIR)/run ]; then \
	  rm $(PNR_DIR)/run; \
	  $(PNR_ORFS) IW_FILELIST=$(PNR_SRC)/unit.f > $(PNR_BUILD)/$(PNR_NAME).log 2>&1 || \
	    { tail -40 $(PNR_BUILD)/$(PNR_NAME).log; echo "RESULT pnr-$(PNR_NAME) FAIL flow"; exit 1; }; \
	  $(call pnr_hash,$(PNR_SRC),$(PNR_SRC)/unit.f) > $(PNR_DIR)/inputs.after && \
	    cmp -s $(PNR_DIR)/inputs.pending $(PNR_DIR)/inputs.after || \
	    { echo "RESULT pnr-$(PNR_NAME) FAIL its inputs changed while it ran, or were not hashed"; exit 1; }; \
	  mv $(PNR_DIR)/inputs.pending $(PNR_DIR)/inputs.sha256; \
	fi
	@$(MAKE) --no-print-directory pnr-report

pnr-src: pnr-name flow-home
	mkdir -p $(PNR_DIR)
	if [ "$(PNR_FRESH)" = 1 ] || [ ! -d $(PNR_SRC)/rtl ]; then \
	  rm -rf $(PNR_SRC) $(PNR_DIR)/inputs.sha256 $(PNR_BUILD)/orfs/*/ihp-sg13g2/$(PNR_TOP)/$(PNR_NAME); \
	  mkdir -p $(PNR_SRC) && cp -r $(IW_ROOT)/rtl $(PNR_SRC)/; \
	fi
	python3 $(IW_ROOT)/syn/units.py flist $(PNR_SRC)/rtl/iw_ofdm_rx.f $(PNR_UNIT) > $(PNR_SRC)/unit.f

# synthesis and floorplan only, to check that the flow takes a layout top before a long run
pnr-floorplan: pnr-src
	$(PNR_ORFS) IW_FILELIST=$(PNR_SRC)/unit.f floorplan > $(PNR_BUILD)/$(PNR_NAME)_floorplan.log 2>&1 || \
	  (tail -40 $(PNR_BUILD)/$(PNR_NAME)_floorplan.log; \
	   echo "RESULT pnr-floorplan-$(PNR_NAME) FAIL flow"; exit 1)
	@test -f $(PNR_RESULTS)/2_floorplan.odb || \
	  (echo "RESULT pnr-floorplan-$(PNR_NAME) FAIL no 2_floorplan.odb"; exit 1)
	@python3 $(IW_ROOT)/syn/pnr_floorplan.py $(PNR_NAME) $(PNR_TOP) $(PNR_BUILD)/orfs

# The figures of a finished layout, read again without running the flow. A layout made before the
# flow read the unit's own file list is read with the top's list from its snapshot.
PNR_TIMING_LOG = $(PNR_BUILD)/$(PNR_NAME)_timing.log
pnr-report: pnr-name flow-home
	@test -f $(PNR_RESULTS)/6_final.odb || \
	  (echo "RESULT pnr-$(PNR_NAME) FAIL no finished layout of $(PNR_TOP) in $(PNR_RESULTS)"; exit 1)
	@filelist=$(PNR_SRC)/unit.f; [ -f $$filelist ] || filelist=$(PNR_SRC)/rtl/iw_ofdm_rx.f; \
	  IW_REPORT=$(PNR_BUILD)/$(PNR_NAME)_report.txt IW_STAGE=final \
	  $(PNR_ORFS) IW_FILELIST=$$filelist RUN_SCRIPT=$(IW_ROOT)/syn/timing.tcl run > $(PNR_TIMING_LOG) 2>&1; \
	  status=$$?; grep -E '^MEASURED ' $(PNR_TIMING_LOG); \
	  if [ $$status != 0 ] || ! grep -q '^RESULT ' $(PNR_TIMING_LOG); then \
	    grep '^RESULT ' $(PNR_TIMING_LOG) || tail -20 $(PNR_TIMING_LOG); \
	    echo "RESULT pnr-$(PNR_NAME) FAIL timing report"; exit 1; \
	  fi
	@python3 $(IW_ROOT)/syn/pnr_report.py $(PNR_NAME) $(PNR_TOP) $(PNR_BUILD)/orfs \
	  $(PNR_BUILD)/$(PNR_NAME)_report.txt

UNIT_TESTS += sram-check

# the macro tiling against the wrapper contract, on the PDK's functional macro models
SRAM_CHECK_BUILD := $(SYN_BUILD)/sram_check
SRAM_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_CHECK_SIM := $(SRAM_CHECK_BUILD)/obj/Vtb_sram

$(SRAM_CHECK_SIM): $(wildcard $(IW_ROOT)/rtl/iw_ram_*.sv $(IW_ROOT)/rtl/iw_sram_*.sv $(IW_ROOT)/syn/sram_check/*.sv)
	@test -d $(SRAM_MODELS) || (echo "RESULT sram-check FAIL no macro models in $(SRAM_MODELS)"; exit 1)
	mkdir -p $(SRAM_CHECK_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  +define+IW_SRAM_MACROS +define+FUNCTIONAL -Mdir $(SRAM_CHECK_BUILD)/obj --top-module tb_sram -j 8 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_sram_pkg.sv $(IW_ROOT)/rtl/iw_ram_1p.sv \
	  $(IW_ROOT)/rtl/iw_ram_2p.sv $(IW_ROOT)/rtl/iw_sram_1p.sv $(IW_ROOT)/rtl/iw_sram_2p.sv \
	  $(wildcard $(IW_ROOT)/syn/sram_check/*.sv) $(wildcard $(SRAM_MODELS)/*.v) \
	  > $(SRAM_CHECK_BUILD)/build.log 2>&1 || (tail -40 $(SRAM_CHECK_BUILD)/build.log; exit 1)

sram-check: $(SRAM_CHECK_SIM)
	$(SRAM_CHECK_SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# one unit through synthesis and timing at the slow corner, SYN_UNIT=fe|ddc|sync|fft|chest|eq|csr,
# from a fresh snapshot of rtl/ each time; SYN_TOP and SYN_PARAMS take a module below the unit as
# the top, as PNR_TOP and PNR_PARAMS do for a layout, and the results are named after it
SYN_UNIT ?= sync
SYN_TOP ?= iw_$(SYN_UNIT)
SYN_PARAMS ?=
SYN_NAME ?= $(patsubst iw_%,%,$(SYN_TOP))
SYN_UNIT_DIR = $(SYN_BUILD)/unit_$(SYN_NAME)
SYN_UNIT_SRC = $(SYN_UNIT_DIR)/src
SYN_UNIT_ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(IW_ROOT)/syn/config.mk WORK_HOME=$(SYN_UNIT_DIR)/orfs \
  FLOW_VARIANT=$(SYN_NAME) IW_TOP=$(SYN_TOP) IW_SRC=$(SYN_UNIT_SRC) IW_FILELIST=$(SYN_UNIT_SRC)/unit.f \
  VERILOG_TOP_PARAMS='$(SYN_PARAMS)'

# The hash covers what the run reads (the unit's sources and includes, the syn/ files of
# synthesis, the flow's synthesis scripts, the Yosys version, top and parameters), and is written
# only once Yosys has finished, so that make synth reuses no netlist of a failed or stale run.
.PHONY: synth-unit synth-unit-netlist
synth-unit-netlist: flow-home
	@test -n "$(filter $(SYN_UNIT),$(IW_UNITS))" || \
	  (echo "RESULT synth-$(SYN_NAME) FAIL SYN_UNIT=$(SYN_UNIT) is not a unit"; exit 1)
	rm -rf $(SYN_UNIT_DIR)
	mkdir -p $(SYN_UNIT_SRC) && cp -r $(IW_ROOT)/rtl $(SYN_UNIT_SRC)/
	python3 $(IW_ROOT)/syn/units.py flist $(SYN_UNIT_SRC)/rtl/iw_ofdm_rx.f $(SYN_UNIT) > $(SYN_UNIT_SRC)/unit.f
	python3 $(IW_ROOT)/syn/units.py hash --src $(SYN_UNIT_SRC) --flist $(SYN_UNIT_SRC)/unit.f \
	  --top $(SYN_TOP) $(if $(SYN_PARAMS),--params '$(SYN_PARAMS)') > $(SYN_UNIT_DIR)/inputs.pending
	/usr/bin/time -v -o $(SYN_UNIT_DIR)/yosys.time $(SYN_UNIT_ORFS) synth > $(SYN_BUILD)/unit_$(SYN_NAME).log 2>&1 || \
	  (tail -40 $(SYN_BUILD)/unit_$(SYN_NAME).log; echo "RESULT synth-$(SYN_NAME) FAIL yosys"; exit 1)
	mv $(SYN_UNIT_DIR)/inputs.pending $(SYN_UNIT_DIR)/inputs.sha256
	@python3 $(IW_ROOT)/syn/units.py usage $(SYN_UNIT_DIR)/yosys.time "synth-$(SYN_NAME) synthesis"

synth-unit: synth-unit-netlist
	@$(MAKE) --no-print-directory synth-unit-timing

# the memory and storage checks and the timing of make synth-unit again, on the netlist that it
# left; the storage is that of the same snapshot elaborated by syn/elab.tcl
.PHONY: synth-unit-timing
synth-unit-timing: flow-home
	@test -f $(SYN_UNIT_DIR)/inputs.sha256 || \
	  (echo "RESULT synth-$(SYN_NAME) FAIL no finished netlist in $(SYN_UNIT_DIR)"; exit 1)
	@rm -rf $(SYN_UNIT_DIR)/elab && mkdir -p $(SYN_UNIT_DIR)/elab
	@cd $(SYN_UNIT_DIR)/elab && IW_ROOT=$(SYN_UNIT_SRC) IW_ELAB_TOP=$(SYN_TOP) \
	  IW_ELAB_FILELIST=$(SYN_UNIT_SRC)/unit.f IW_ELAB_PARAMS='$(SYN_PARAMS)' \
	  $(YOSYS) -q -c $(IW_ROOT)/syn/elab.tcl > $(SYN_UNIT_DIR)/elab.log 2>&1 || \
	  (tail -20 $(SYN_UNIT_DIR)/elab.log; echo "RESULT synth-$(SYN_NAME) FAIL elaboration"; exit 1)
	@python3 $(IW_ROOT)/syn/ram_check.py --unit $(SYN_UNIT) --storage $(SYN_UNIT_DIR)/elab/storage.json \
	  $(SYN_UNIT_DIR)/orfs/results/ihp-sg13g2/$(SYN_TOP)/$(SYN_NAME)/mem.json
	@$(call iw_timing,$(SYN_UNIT_ORFS),synth,$(SYN_BUILD)/unit_$(SYN_NAME)_report.txt,$(SYN_BUILD)/unit_$(SYN_NAME)_timing.log,synth-$(SYN_NAME))
