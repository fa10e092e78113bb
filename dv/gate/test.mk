# gate-level runs on netlists of make synth-unit, make synth or make pnr, outside CI

GATE_BUILD := $(BUILD)/gate
GATE_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
GATE_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GATE_LIB = $(GATE_CELLS)/lib/sg13g2_stdcell_typ_1p20V_25C.lib

# reset from X in Icarus, GATE_UNIT=fe|csr|eq|top, on the netlist of make synth-unit (make synth for
# top) unless GATE_NETLIST names another (the 6_final.v of a layout)
GATE_UNIT ?= csr
ifeq ($(GATE_UNIT),top)
GATE_NETLIST ?= $(BUILD)/syn/orfs/results/ihp-sg13g2/iw_ofdm_rx/full/1_2_yosys.v
else
GATE_NETLIST ?= $(BUILD)/syn/unit_$(GATE_UNIT)/orfs/results/ihp-sg13g2/iw_$(GATE_UNIT)/$(GATE_UNIT)/1_2_yosys.v
endif
GATE_X_BUILD = $(GATE_BUILD)/x_$(GATE_UNIT)
GATE_X_TIME = /usr/bin/time -f 'MEASURED gate-x-$(GATE_UNIT) $(1) %e s, %M kB peak'

.PHONY: gate-x gate-x-fe gate-x-csr gate-x-eq gate-x-top gate-top-netlist gate-top-sim gate-top-one-carrier

gate-x:
	@test -f $(GATE_NETLIST) || \
	  (echo "RESULT gate-x-$(GATE_UNIT) FAIL no netlist $(GATE_NETLIST)"; exit 1)
	@test -f $(IW_ROOT)/dv/gate/iw_gate_$(GATE_UNIT)_tb.sv || \
	  (echo "RESULT gate-x-$(GATE_UNIT) FAIL no testbench for $(GATE_UNIT)"; exit 1)
	@test -d $(GATE_SRAM) && test -d $(GATE_CELLS)/verilog && test -x /usr/bin/time || \
	  (echo "RESULT gate-x-$(GATE_UNIT) FAIL no cell models under PDK_ROOT or no /usr/bin/time"; exit 1)
	mkdir -p $(GATE_X_BUILD)
	$(call GATE_X_TIME,build) -o $(GATE_X_BUILD)/build.time \
	  iverilog -g2012 -gno-specify -DFUNCTIONAL -o $(GATE_X_BUILD)/sim -s iw_gate_$(GATE_UNIT)_tb \
	  -I $(IW_ROOT)/dv/gate $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/dv/gate/iw_gate_$(GATE_UNIT)_tb.sv \
	  $(GATE_NETLIST) $(GATE_CELLS)/verilog/sg13g2_stdcell.v $(GATE_CELLS)/verilog/sg13g2_udp.v \
	  $(wildcard $(GATE_SRAM)/*.v) > $(GATE_X_BUILD)/build.log 2>&1 || \
	  (tail -20 $(GATE_X_BUILD)/build.log; echo "RESULT gate-x-$(GATE_UNIT) FAIL build"; exit 1)
	@cat $(GATE_X_BUILD)/build.time
	@$(call GATE_X_TIME,run) -o $(GATE_X_BUILD)/sim.time vvp -n $(GATE_X_BUILD)/sim \
	  > $(GATE_X_BUILD)/sim.log 2>&1; status=$$?; \
	  grep -E '^(ERROR|MEASURED)' $(GATE_X_BUILD)/sim.log; cat $(GATE_X_BUILD)/sim.time; \
	  if [ $$status = 0 ] && grep -q '^RESULT tb PASS' $(GATE_X_BUILD)/sim.log; then \
	    echo "RESULT gate-x-$(GATE_UNIT) PASS"; \
	  else \
	    tail -5 $(GATE_X_BUILD)/sim.log; echo "RESULT gate-x-$(GATE_UNIT) FAIL"; exit 1; \
	  fi

gate-x-fe:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=fe

gate-x-csr:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=csr

gate-x-eq:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=eq

gate-x-top:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=top

# The one-carrier top-level test on the netlist of make synth. Yosys reads the cell functions from
# Liberty and flattens the design, so that Verilator sees plain gates and flops, while the SRAM
# macros stay as instances of the PDK's functional models. The SRAM models are read with
# FUNCTIONAL defined because Yosys does not parse their timing branch.
GATE_TOP_NETLIST ?= $(BUILD)/syn/orfs/results/ihp-sg13g2/iw_ofdm_rx/full/1_2_yosys.v
GATE_TOP_BUILD := $(GATE_BUILD)/top
GATE_TOP_FLAT := $(GATE_TOP_BUILD)/iw_ofdm_rx_flat.v
GATE_TOP_SIM := $(GATE_TOP_BUILD)/obj/Viw_top_tb
GATE_TOP_YOSYS = read_liberty -ignore_miss_func $(GATE_LIB); \
  read_verilog -DFUNCTIONAL -lib $(wildcard $(GATE_SRAM)/RM_IHPSG13_*x*.v); \
  read_verilog $(GATE_TOP_NETLIST); hierarchy -top iw_ofdm_rx; \
  setattr -mod -unset keep_hierarchy; flatten; write_verilog -noattr $(GATE_TOP_FLAT)

gate-top-netlist:
	@test -f $(GATE_TOP_NETLIST) || \
	  (echo "RESULT gate-top FAIL no netlist $(GATE_TOP_NETLIST), run make synth"; exit 1)
	mkdir -p $(GATE_TOP_BUILD)
	$(YOSYS) -q -l $(GATE_TOP_BUILD)/flatten.log -p '$(GATE_TOP_YOSYS)' || \
	  (tail -20 $(GATE_TOP_BUILD)/flatten.log; echo "RESULT gate-top FAIL flatten"; exit 1)

gate-top-sim: gate-top-netlist
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) -Wno-lint -Wno-style -DFUNCTIONAL --top-module iw_top_tb \
	  $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/dv/csr/iw_regs_pkg.sv $(IW_ROOT)/dv/top/iw_axis_check.sv \
	  $(IW_ROOT)/dv/top/iw_top_tb.sv $(GATE_TOP_FLAT) $(wildcard $(GATE_SRAM)/*.v) \
	  -Mdir $(GATE_TOP_BUILD)/obj -o Viw_top_tb > $(GATE_TOP_BUILD)/build.log 2>&1 || \
	  (tail -40 $(GATE_TOP_BUILD)/build.log; echo "RESULT gate-top FAIL build"; exit 1)

gate-top-one-carrier: gate-top-sim pyenv
	TOP_SIM=$(GATE_TOP_SIM) TOP_BUILD=$(GATE_TOP_BUILD) $(TOP_RUN) one-carrier top_one_carrier stream yes
