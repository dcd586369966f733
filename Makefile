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

.PHONY: all lint test elab model formal coverage mutants mutant-proofs synth pnr clean
all: lint test elab

include $(sort $(wildcard mk/*.mk))

# TEST_JOBS tests run at once, after the simulators they share have been built
TEST_JOBS ?= $(shell nproc)

test:
	$(PYTHON) dv/scripts/run_tests.py --kind test --make "$(MAKE)" --timeout $(COVERAGE_TIMEOUT) \
	  --jobs $(TEST_JOBS) --coverage $(COVERAGE_BUILD) --verilator "$(COVERAGE_VERILATOR)" $(TESTS)

# The proofs write to folders of their own, so they run side by side too
formal:
	$(PYTHON) dv/scripts/run_tests.py --kind formal --make "$(MAKE)" --jobs $(TEST_JOBS) $(FORMAL)

model:
	$(PYTHON) dv/scripts/run_tests.py --kind model --make "$(MAKE)" $(MODELS)

clean:
	rm -rf $(BUILD_DIR)

# MUTANTS names a subset of the table, MUTANT_JOBS the mutants run at once
MUTANTS ?=
MUTANT_JOBS ?= $(shell nproc)
MUTANT_ARGS = --jobs $(MUTANT_JOBS) $(if $(MUTANTS),--only $(MUTANTS))

mutants:
	$(PYTHON) dv/mutants/run.py $(MUTANT_ARGS)

# The equivalence proofs alone, on fresh copies, without the tests
mutant-proofs:
	$(PYTHON) dv/mutants/run.py --proof-only $(MUTANT_ARGS)
