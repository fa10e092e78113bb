IW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export IW_ROOT

BUILD ?= $(IW_ROOT)/build
VENV ?= $(BUILD)/venv
PY := $(VENV)/bin/python
export PY
SEED ?= 1

TOP := iw_ofdm_rx
TOP_F := $(IW_ROOT)/rtl/$(TOP).f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# each unit and test folder adds its targets to these lists
UNIT_TESTS :=
TOP_TESTS :=
FORMAL_JOBS :=

# The simulation builds compile the RAM wrappers' check of unwritten words. RAM_UNWRITTEN=1 turns
# it on in a run (+iw_ram_unwritten) and moves the run's outputs to folders of their own, and each
# target in RAM_UNWRITTEN_TESTS also runs that way as TARGET-unwritten.
RAM_CHECK := +define+IW_RAM_CHECK
RAM_UNWRITTEN ?=
RAM_PLUSARG := $(if $(RAM_UNWRITTEN),+iw_ram_unwritten)
RAM_SUFFIX := $(if $(RAM_UNWRITTEN),-unwritten)
RAM_UNWRITTEN_TESTS :=
export RAM_PLUSARG RAM_SUFFIX

# fails a run (2) whose log (1) lacks the wrappers' lines although the check was on
ram_lines = $(if $(RAM_UNWRITTEN),grep -q '^MEASURED ram-unwritten' $(1) || \
  { echo "RESULT $(2) FAIL no ram-unwritten line in $(1)"; exit 1; },true)

include $(sort $(wildcard $(IW_ROOT)/dv/*/test.mk))
include $(sort $(wildcard $(IW_ROOT)/formal/*/formal.mk))
-include $(IW_ROOT)/syn/synth.mk

.PHONY: $(addsuffix -unwritten,$(RAM_UNWRITTEN_TESTS))
$(addsuffix -unwritten,$(RAM_UNWRITTEN_TESTS)): %-unwritten:
	$(MAKE) --no-print-directory $* RAM_UNWRITTEN=1

.PHONY: all ci pyenv lint elab test coverage formal mutants clean

all: lint elab test

# what every landing runs
ci: lint elab test coverage mutants formal

pyenv: $(VENV)/.done

$(VENV)/.done: $(IW_ROOT)/dv/requirements.txt
	python3 -m venv --system-site-packages $(VENV)
	$(VENV)/bin/pip install --quiet -r $<
	touch $@

lint:
	$(VERILATOR) --lint-only -Wall -f $(TOP_F) $(IW_ROOT)/rtl/lint/verilator.vlt --top-module $(TOP)
	$(SLANG) -f $(TOP_F) --top $(TOP) --error-limit=50

elab:
	mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(YOSYS) -q -c $(IW_ROOT)/syn/elab.tcl
	python3 $(IW_ROOT)/syn/ram_check.py --label elab --storage $(BUILD)/elab/storage.json

test: pyenv
	$(PY) $(IW_ROOT)/scripts/run_tests.py --known $(IW_ROOT)/doc/known_issues.rst $(UNIT_TESTS) $(TOP_TESTS)

# proofs run side by side, one per core, each stopped after FORMAL_LIMIT seconds; the two
# longest equivalence runs take several cores for more than the limit and run on their own
FORMAL_PARALLEL ?= $(shell nproc)
FORMAL_LIMIT ?= 480
FORMAL_OUTSIDE_CI := equiv-chest-m11 equiv-sync-m16 equiv-ddc-m41

formal: pyenv
	$(PY) $(IW_ROOT)/scripts/run_tests.py --known $(IW_ROOT)/doc/known_issues.rst \
	  --jobs $(FORMAL_PARALLEL) --timeout $(FORMAL_LIMIT) $(filter-out $(FORMAL_OUTSIDE_CI),$(FORMAL_JOBS))

clean:
	rm -rf $(BUILD)

# units whose share of the mutant table runs in CI
MUTANT_UNITS ?= eq csr chest ddc sync fft fe

mutants: pyenv
	cd $(IW_ROOT) && $(PY) scripts/mutants.py run --jobs 4 $(MUTANT_UNITS)
