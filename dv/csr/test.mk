UNIT_TESTS += test-csr

CSR_BUILD := $(BUILD)/csr
CSR_SEED ?= $(SEED)

.PHONY: test-csr

$(CSR_BUILD)/obj/Vtb_csr: $(IW_ROOT)/dv/csr/tb_csr.sv $(IW_ROOT)/dv/csr/iw_regs_pkg.sv $(wildcard $(IW_ROOT)/rtl/csr/*.sv) $(IW_ROOT)/rtl/csr/iw_csr.f
	mkdir -p $(CSR_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(CSR_BUILD)/obj --top-module tb_csr -j 8 \
	  +incdir+$(IW_ROOT)/rtl $(IW_ROOT)/rtl/iw_pkg.sv $(IW_ROOT)/rtl/iw_rst_sync.sv \
	  -f $(IW_ROOT)/rtl/csr/iw_csr.f $(IW_ROOT)/dv/csr/iw_regs_pkg.sv $(IW_ROOT)/dv/csr/tb_csr.sv \
	  > $(CSR_BUILD)/build.log 2>&1 || (tail -40 $(CSR_BUILD)/build.log; exit 1)

test-csr: $(CSR_BUILD)/obj/Vtb_csr
	mkdir -p $(CSR_BUILD)/gen
	$(PY) $(IW_ROOT)/scripts/gen_regs.py --header $(CSR_BUILD)/gen/iw_ofdm_rx_regs.h \
	  --package $(CSR_BUILD)/gen/iw_regs_pkg.sv
	@if diff -q $(CSR_BUILD)/gen/iw_ofdm_rx_regs.h $(IW_ROOT)/sw/iw_ofdm_rx_regs.h \
	  && diff -q $(CSR_BUILD)/gen/iw_regs_pkg.sv $(IW_ROOT)/dv/csr/iw_regs_pkg.sv \
	  && gcc -std=c99 -Wall -Werror -fsyntax-only -x c $(IW_ROOT)/sw/iw_ofdm_rx_regs.h; then \
	  echo "RESULT csr-header PASS"; else echo "RESULT csr-header FAIL"; exit 1; fi
	cd $(CSR_BUILD) && ./obj/Vtb_csr +verilator+rand+reset+2 +verilator+seed+$(CSR_SEED) \
	  +seed=$(CSR_SEED) > run.log 2>&1; rc=$$?; cat run.log | grep -E '^(RESULT|MEASURED)|Error|ERROR' ; \
	  test $$rc -eq 0 && grep -q '^RESULT test-csr PASS' run.log && ! grep -q 'FAIL' run.log
