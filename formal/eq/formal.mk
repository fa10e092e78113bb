EQ_FORMAL_JOBS := formal-eq-buffer-prove formal-eq-buffer-prove_full formal-eq-buffer-order \
  formal-eq-buffer-cover
FORMAL_JOBS += $(EQ_FORMAL_JOBS)

EQ_FORMAL_BUILD := $(BUILD)/formal/eq
EQ_FORMAL_PKG := $(IW_ROOT)/build/formal/small_eq/iw_pkg.sv

.PHONY: $(EQ_FORMAL_JOBS)

# Jobs that run side by side build the same reduced packages, so each is written under a
# temporary name and renamed, and no job reads a half-written file.

# six-re symbols in a 16-entry buffer keep the full size's ratio of 2,048 to 768
$(EQ_FORMAL_PKG): $(IW_ROOT)/rtl/iw_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/NumActive = 768;/NumActive = 6;/' -e 's/DcIndex = 384;/DcIndex = 2;/' $< > $@.$$$$ && mv $@.$$$$ $@
	grep -q 'NumActive = 6;' $@ && grep -q 'DcIndex = 2;' $@

# prove: accounting at the small size, prove_full: the same at 2,048 and 768, both by
# 4-induction; order: bmc depth 20 at the small size; cover: a whole symbol leaves
$(EQ_FORMAL_JOBS): formal-eq-buffer-%: $(EQ_FORMAL_PKG)
	mkdir -p $(EQ_FORMAL_BUILD)
	cd $(IW_ROOT)/formal/eq && sby -f -d $(EQ_FORMAL_BUILD)/buffer_$* eq_buffer.sby $* \
	  > $(EQ_FORMAL_BUILD)/buffer_$*.log 2>&1; rc=$$?; tail -3 $(EQ_FORMAL_BUILD)/buffer_$*.log; \
	  if test $$rc -eq 0 && grep -q 'DONE (PASS' $(EQ_FORMAL_BUILD)/buffer_$*.log; then \
	  echo "RESULT formal-eq-buffer-$* PASS"; else echo "RESULT formal-eq-buffer-$* FAIL"; exit 1; fi
