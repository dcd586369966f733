# Delmar IFU build, test and sign-off targets

SHELL := /bin/bash
export TMPDIR ?= /tmp

export BUILD_DIR ?= build
JOBS ?= 2
PYTHON ?= python3
VERILATOR ?= verilator

TESTS :=
FORMAL :=
MODELS :=

.PHONY: all lint test elab model formal coverage mutants synth pnr clean
all: lint test elab

include $(sort $(wildcard mk/*.mk))

test:
	$(PYTHON) dv/scripts/run_tests.py --kind test --make "$(MAKE)" --timeout $(COVERAGE_TIMEOUT) \
	  --coverage $(COVERAGE_BUILD) --verilator "$(COVERAGE_VERILATOR)" $(TESTS)

formal:
	$(PYTHON) dv/scripts/run_tests.py --kind formal --make "$(MAKE)" $(FORMAL)

model:
	$(PYTHON) dv/scripts/run_tests.py --kind model --make "$(MAKE)" $(MODELS)

clean:
	rm -rf $(BUILD_DIR)

mutants:
	$(PYTHON) dv/mutants/run.py
