# gate-level runs on netlists of make synth-unit, make synth or make pnr, outside CI

GATE_BUILD := $(BUILD)/gate
GATE_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
GATE_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GATE_LIB = $(GATE_CELLS)/lib/sg13g2_stdcell_typ_1p20V_25C.lib

# reset from X in Icarus, GATE_UNIT=fe|ddc|sync|fft|chest|eq|csr|top, on the netlist of make synth-unit (make synth for
# top) unless GATE_NETLIST names another (the 6_final.v of a layout)
GATE_UNIT ?= csr
ifeq ($(GATE_UNIT),top)
GATE_NETLIST ?= $(BUILD)/syn/orfs/results/ihp-sg13g2/iw_ofdm_rx/full/1_2_yosys.v
else
GATE_NETLIST ?= $(BUILD)/syn/unit_$(GATE_UNIT)/orfs/results/ihp-sg13g2/iw_$(GATE_UNIT)/$(GATE_UNIT)/1_2_yosys.v
endif
GATE_X_BUILD = $(GATE_BUILD)/x_$(GATE_UNIT)
GATE_X_TIME = /usr/bin/time -f 'MEASURED gate-x-$(GATE_UNIT) $(1) %e s, %M kB peak'

.PHONY: gate-x gate-x-fe gate-x-ddc gate-x-sync gate-x-fft gate-x-chest gate-x-eq gate-x-csr gate-x-top
.PHONY: gate-top-netlist gate-top-sim gate-top-one-carrier gate-func gate-eq gate-fft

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

gate-x-ddc:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=ddc

gate-x-sync:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=sync

gate-x-fft:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=fft

gate-x-chest:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=chest

gate-x-eq:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=eq

gate-x-csr:
	$(MAKE) --no-print-directory gate-x GATE_UNIT=csr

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

# A short case on the netlist of make synth-unit (GATE_NETLIST names another) against the RTL,
# GATE_UNIT=eq|fft. The RTL runs in Verilator and the netlist in Icarus from X, on one stimulus
# file, and gate_case.py compares their traces clock by clock.
GATE_FUNC_BUILD = $(GATE_BUILD)/func_$(GATE_UNIT)
GATE_FUNC_TB = iw_gate_$(GATE_UNIT)_func_tb
GATE_FUNC_TIME = /usr/bin/time -f 'MEASURED gate-$(GATE_UNIT) $(1) %e s, %M kB peak'
GATE_FUNC_RTL_eq = $(IW_ROOT)/rtl/iw_ram_1p.sv -f $(IW_ROOT)/rtl/eq/iw_eq.f
GATE_FUNC_RTL_fft = $(IW_ROOT)/rtl/iw_ram_1p.sv $(IW_ROOT)/rtl/iw_ram_2p.sv -f $(IW_ROOT)/rtl/fft/iw_fft.f
GATE_FUNC_FAIL = echo "RESULT gate-$(GATE_UNIT) FAIL $(1)"; exit 1

gate-func: pyenv
	@test -n "$(GATE_FUNC_RTL_$(GATE_UNIT))" || ($(call GATE_FUNC_FAIL,no RTL list for $(GATE_UNIT)))
	@test -f $(GATE_NETLIST) || ($(call GATE_FUNC_FAIL,no netlist $(GATE_NETLIST)))
	@test -d $(GATE_SRAM) && test -d $(GATE_CELLS)/verilog && test -x /usr/bin/time || \
	  ($(call GATE_FUNC_FAIL,no cell models under PDK_ROOT or no /usr/bin/time))
	rm -rf $(GATE_FUNC_BUILD) && mkdir -p $(GATE_FUNC_BUILD)
	$(PY) $(IW_ROOT)/dv/gate/gate_case.py gen $(GATE_UNIT) --out $(GATE_FUNC_BUILD)/stim.txt \
	  --seed $(SEED) || ($(call GATE_FUNC_FAIL,stimulus))
	$(call GATE_FUNC_TIME,RTL build) -o $(GATE_FUNC_BUILD)/rtl_build.time \
	  $(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(GATE_FUNC_BUILD)/rtl --top-module $(GATE_FUNC_TB) -j 4 +incdir+$(IW_ROOT)/rtl \
	  $(IW_ROOT)/rtl/iw_pkg.sv $(GATE_FUNC_RTL_$(GATE_UNIT)) $(IW_ROOT)/dv/gate/$(GATE_FUNC_TB).sv \
	  > $(GATE_FUNC_BUILD)/rtl_build.log 2>&1 || \
	  (tail -20 $(GATE_FUNC_BUILD)/rtl_build.log; $(call GATE_FUNC_FAIL,RTL build))
	@cat $(GATE_FUNC_BUILD)/rtl_build.time
	$(call GATE_FUNC_TIME,netlist build) -o $(GATE_FUNC_BUILD)/gate_build.time \
	  iverilog -g2012 -gno-specify -DFUNCTIONAL -o $(GATE_FUNC_BUILD)/gate_sim -s $(GATE_FUNC_TB) \
	  $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/dv/gate/$(GATE_FUNC_TB).sv $(GATE_NETLIST) \
	  $(GATE_CELLS)/verilog/sg13g2_stdcell.v $(GATE_CELLS)/verilog/sg13g2_udp.v \
	  $(wildcard $(GATE_SRAM)/*.v) > $(GATE_FUNC_BUILD)/gate_build.log 2>&1 || \
	  (tail -20 $(GATE_FUNC_BUILD)/gate_build.log; $(call GATE_FUNC_FAIL,netlist build))
	@cat $(GATE_FUNC_BUILD)/gate_build.time
	@cd $(GATE_FUNC_BUILD) && $(call GATE_FUNC_TIME,RTL run) -o rtl_run.time \
	  ./rtl/V$(GATE_FUNC_TB) +verilator+rand+reset+2 +verilator+seed+$(SEED) +stim=stim.txt \
	  +trace=rtl_trace.txt > rtl_run.log 2>&1; status=$$?; cat rtl_run.time; \
	  if [ $$status != 0 ] || grep -q -E 'RESULT tb FAIL|%Error' rtl_run.log; then \
	    tail -10 rtl_run.log; $(call GATE_FUNC_FAIL,RTL run); fi
	@cd $(GATE_FUNC_BUILD) && $(call GATE_FUNC_TIME,netlist run) -o gate_run.time \
	  vvp -n ./gate_sim +stim=stim.txt +trace=gate_trace.txt > gate_run.log 2>&1; status=$$?; \
	  cat gate_run.time; \
	  if [ $$status != 0 ] || grep -q -E 'RESULT tb FAIL|ERROR' gate_run.log || \
	     ! grep -q 'func_tb ran' gate_run.log; then \
	    tail -10 gate_run.log; $(call GATE_FUNC_FAIL,netlist run); fi
	@$(PY) $(IW_ROOT)/dv/gate/gate_case.py compare $(GATE_UNIT) $(GATE_FUNC_BUILD)/rtl_trace.txt \
	  $(GATE_FUNC_BUILD)/gate_trace.txt

gate-eq:
	$(MAKE) --no-print-directory gate-func GATE_UNIT=eq

gate-fft:
	$(MAKE) --no-print-directory gate-func GATE_UNIT=fft
