UNIT_TESTS += test-ram-check

RAM_TB_BUILD := $(BUILD)/ram
RAM_TB_SIM := $(RAM_TB_BUILD)/obj/Vtb_ram_unwritten
RAM_TB_RUN := $(RAM_TB_SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test-ram-check

$(RAM_TB_SIM): $(IW_ROOT)/dv/ram/tb_ram_unwritten.sv $(IW_ROOT)/rtl/iw_ram_1p.sv $(IW_ROOT)/rtl/iw_ram_2p.sv
	mkdir -p $(RAM_TB_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  $(RAM_CHECK) -Mdir $(RAM_TB_BUILD)/obj --top-module tb_ram_unwritten -j 8 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_ram_1p.sv $(IW_ROOT)/rtl/iw_ram_2p.sv \
	  $(IW_ROOT)/dv/ram/tb_ram_unwritten.sv > $(RAM_TB_BUILD)/build.log 2>&1 \
	  || (tail -40 $(RAM_TB_BUILD)/build.log; exit 1)

# the wrappers' check of unwritten words against the testbench's model, with +iw_ram_unwritten
# (poison, counts, the reset rule) and without it (stored data on every read)
test-ram-check: $(RAM_TB_SIM)
	$(RAM_TB_RUN) +iw_ram_unwritten > $(RAM_TB_BUILD)/on.log 2>&1; on=$$?; \
	  $(RAM_TB_RUN) > $(RAM_TB_BUILD)/off.log 2>&1; off=$$?; \
	  grep -hE '^(RESULT|MEASURED|ERROR)|%Error' $(RAM_TB_BUILD)/on.log $(RAM_TB_BUILD)/off.log | head -40; \
	  test $$on -eq 0 && test $$off -eq 0 \
	  && test $$(grep -c '^RESULT ram-unwritten-tb PASS' $(RAM_TB_BUILD)/on.log $(RAM_TB_BUILD)/off.log \
	    | grep -c ':1$$') -eq 2 \
	  && grep -q '^MEASURED ram-unwritten tb_ram_unwritten.u_one' $(RAM_TB_BUILD)/on.log \
	  && ! grep -q 'ram-unwritten tb_ram_unwritten' $(RAM_TB_BUILD)/off.log \
	  && ! grep -qE 'FAIL|%Error' $(RAM_TB_BUILD)/on.log $(RAM_TB_BUILD)/off.log
