# synthesis and layout trials, run outside CI

SYN_BUILD := $(BUILD)/syn
PNR_BUILD := $(BUILD)/pnr
PNR_UNIT ?= eq

SYN_ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(IW_ROOT)/syn/config.mk WORK_HOME=$(SYN_BUILD)/orfs FLOW_VARIANT=full
PNR_SRC = $(PNR_BUILD)/$(PNR_UNIT)/src
PNR_ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(IW_ROOT)/syn/config.mk WORK_HOME=$(PNR_BUILD)/orfs FLOW_VARIANT=$(PNR_UNIT) \
  IW_TOP=iw_$(PNR_UNIT) IW_SRC=$(PNR_SRC)

.PHONY: synth pnr pnr-timing sram-check flow-home

flow-home:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  (echo "RESULT synth FAIL FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1)
	@test -d "$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram" || \
	  (echo "RESULT synth FAIL no sg13g2_sram under PDK_ROOT"; exit 1)

# full design with the SRAM macros, timed at the slow corner
synth: flow-home
	mkdir -p $(SYN_BUILD)
	rm -f $(SYN_BUILD)/orfs/results/ihp-sg13g2/iw_ofdm_rx/full/1_*
	$(SYN_ORFS) synth > $(SYN_BUILD)/synth.log 2>&1 || \
	  (tail -40 $(SYN_BUILD)/synth.log; echo "RESULT synth FAIL yosys"; exit 1)
	python3 $(IW_ROOT)/syn/ram_check.py $(SYN_BUILD)/orfs/results/ihp-sg13g2/iw_ofdm_rx/full/mem.json
	IW_REPORT=$(SYN_BUILD)/synth_report.txt IW_STAGE=synth \
	  $(SYN_ORFS) RUN_SCRIPT=$(IW_ROOT)/syn/timing.tcl run > $(SYN_BUILD)/timing.log 2>&1 || \
	  (tail -40 $(SYN_BUILD)/timing.log; echo "RESULT synth FAIL timing"; exit 1)
	grep -E '^(MEASURED|RESULT) ' $(SYN_BUILD)/timing.log

# one unit through the stock flow, PNR_UNIT=fe|ddc|sync|fft|chest|eq|csr
# The flow reads a snapshot of rtl/, taken once per unit, so that edits made while a layout runs
# do not restart it from synthesis. PNR_FRESH=1 takes a new snapshot.
pnr: flow-home
	mkdir -p $(PNR_BUILD)/$(PNR_UNIT)
	if [ "$(PNR_FRESH)" = 1 ] || [ ! -d $(PNR_SRC)/rtl ]; then \
	  rm -rf $(PNR_SRC) $(PNR_BUILD)/orfs/*/ihp-sg13g2/iw_$(PNR_UNIT)/$(PNR_UNIT); \
	  mkdir -p $(PNR_SRC) && cp -r $(IW_ROOT)/rtl $(PNR_SRC)/; \
	fi
	$(PNR_ORFS) > $(PNR_BUILD)/$(PNR_UNIT).log 2>&1 || \
	  (tail -40 $(PNR_BUILD)/$(PNR_UNIT).log; echo "RESULT pnr-$(PNR_UNIT) FAIL flow"; exit 1)
	IW_REPORT=$(PNR_BUILD)/$(PNR_UNIT)_report.txt IW_STAGE=final \
	  $(PNR_ORFS) RUN_SCRIPT=$(IW_ROOT)/syn/timing.tcl run > $(PNR_BUILD)/$(PNR_UNIT)_timing.log 2>&1 || \
	  (tail -40 $(PNR_BUILD)/$(PNR_UNIT)_timing.log; echo "RESULT pnr-$(PNR_UNIT) FAIL timing"; exit 1)
	grep -E '^(MEASURED|RESULT) ' $(PNR_BUILD)/$(PNR_UNIT)_timing.log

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
# from a fresh snapshot of rtl/ each time
SYN_UNIT ?= sync
SYN_UNIT_SRC = $(SYN_BUILD)/unit_$(SYN_UNIT)/src
SYN_UNIT_ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(IW_ROOT)/syn/config.mk WORK_HOME=$(SYN_BUILD)/unit_$(SYN_UNIT)/orfs \
  FLOW_VARIANT=$(SYN_UNIT) IW_TOP=iw_$(SYN_UNIT) IW_SRC=$(SYN_UNIT_SRC)

.PHONY: synth-unit
synth-unit: flow-home
	rm -rf $(SYN_BUILD)/unit_$(SYN_UNIT)
	mkdir -p $(SYN_UNIT_SRC) && cp -r $(IW_ROOT)/rtl $(SYN_UNIT_SRC)/
	$(SYN_UNIT_ORFS) synth > $(SYN_BUILD)/unit_$(SYN_UNIT).log 2>&1 || \
	  (tail -40 $(SYN_BUILD)/unit_$(SYN_UNIT).log; echo "RESULT synth-$(SYN_UNIT) FAIL yosys"; exit 1)
	IW_REPORT=$(SYN_BUILD)/unit_$(SYN_UNIT)_report.txt IW_STAGE=synth \
	  $(SYN_UNIT_ORFS) RUN_SCRIPT=$(IW_ROOT)/syn/timing.tcl run > $(SYN_BUILD)/unit_$(SYN_UNIT)_timing.log 2>&1 || \
	  (tail -40 $(SYN_BUILD)/unit_$(SYN_UNIT)_timing.log; echo "RESULT synth-$(SYN_UNIT) FAIL timing"; exit 1)
	grep -E '^RESULT ' $(SYN_BUILD)/unit_$(SYN_UNIT)_timing.log
	@# the per-unit table attributes only the top module's own cells, so the worst endpoint is printed apart
	@awk 'NR > 4 && NF { print "MEASURED synth-$(SYN_UNIT) worst endpoint slack " $$1 " ns at " $$NF; exit }' \
	  $(SYN_BUILD)/unit_$(SYN_UNIT)_report.txt
