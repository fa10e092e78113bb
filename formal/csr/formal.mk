CSR_FORMAL_JOBS := formal-csr-carrier formal-csr-response
FORMAL_JOBS += $(CSR_FORMAL_JOBS)

CSR_FORMAL_BUILD := $(BUILD)/formal/csr

.PHONY: $(CSR_FORMAL_JOBS)

# restart spacing and service, epoch, in-flight count and gap flags, unbounded by 4-induction
formal-csr-carrier:
	mkdir -p $(CSR_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/csr && sby -f -d $(CSR_FORMAL_BUILD)/carrier csr_carrier.sby prove \
	  > $(CSR_FORMAL_BUILD)/carrier.log 2>&1; rc=$$?; tail -3 $(CSR_FORMAL_BUILD)/carrier.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CSR_FORMAL_BUILD)/carrier.log; then \
	  echo "RESULT formal-csr-carrier PASS"; else echo "RESULT formal-csr-carrier FAIL"; exit 1; fi

# response from flops with no data or error outside a ready access, and a set beating a clear in
# the interrupt status, unbounded by 4-induction
formal-csr-response:
	mkdir -p $(CSR_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/csr && sby -f -d $(CSR_FORMAL_BUILD)/response csr.sby prove \
	  > $(CSR_FORMAL_BUILD)/response.log 2>&1; rc=$$?; tail -3 $(CSR_FORMAL_BUILD)/response.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(CSR_FORMAL_BUILD)/response.log; then \
	  echo "RESULT formal-csr-response PASS"; else echo "RESULT formal-csr-response FAIL"; exit 1; fi
