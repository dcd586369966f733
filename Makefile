# Delmar IFU build, test and sign-off targets

SHELL := /bin/bash
export TMPDIR ?= /tmp

export BUILD_DIR ?= build
JOBS ?= 2
PYTHON ?= python3
VERILATOR ?= verilator
# The unit testbenches run for seconds, so their C++ is compiled without optimization, which
# makes a build several times faster. Builds whose tests run long (top level, FTQ, prediction
# pipeline and its reference model, PMP and PMA) ask for -O1 through SIM_OPT.
SIM_VERILATOR = $(VERILATOR) -MAKEFLAGS OPT_FAST=-O0

TESTS :=
FORMAL :=
MODELS :=

# Verilator's C++ compiles go through ccache where it is installed. Every build of one CI run
# shares the cache, so the runtime library is compiled once per set of flags and a mutant
# copy recompiles only the files that its fault changes.
ifeq ($(origin CCACHE),undefined)
CCACHE := $(shell command -v ccache 2>/dev/null)
endif
ifneq ($(CCACHE),)
export OBJCACHE ?= $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif

.PHONY: all lint test elab model formal coverage mutants mutant-proofs synth pnr clean
all: lint test elab

include $(sort $(wildcard mk/*.mk))

# TEST_JOBS tests run at once, after the simulators they share have been built
TEST_JOBS ?= $(shell nproc)

# The longest tests and proofs start first, so that none of them is left running alone at the end
TESTS_FIRST ?= top_target3 top_b_target3 top_b_t4_prefetch_busy top_t4_prefetch_busy \
  top_b_override_first top_b_far_dispatch itlb_pmp_pma top_override_first top_b_hint_ready_low \
  itlb_tlb top_b_redirect_latency_traffic top_b_redirect_flushed_prefetch top_hint_ready_low \
  top_arready_high top_b_arready_high top_far_dispatch
FORMAL_FIRST ?= fencei fencei_b mshr_b mshr latency_ftq latency_deliver deliver_ibuf latency_icache

test:
	$(PYTHON) dv/scripts/run_tests.py --kind test --make "$(MAKE)" --timeout $(COVERAGE_TIMEOUT) \
	  --jobs $(TEST_JOBS) --coverage $(COVERAGE_BUILD) --verilator "$(COVERAGE_VERILATOR)" \
	  --first "$(TESTS_FIRST)" $(TESTS)

# The proofs write to folders of their own, so they run side by side too. Each proof took
# under ten minutes alone on a loaded machine, so one that slows down fails at 15 minutes.
FORMAL_TIMEOUT ?= 900
formal:
	$(PYTHON) dv/scripts/run_tests.py --kind formal --make "$(MAKE)" --jobs $(TEST_JOBS) \
	  --timeout $(FORMAL_TIMEOUT) --first "$(FORMAL_FIRST)" $(FORMAL)

model:
	$(PYTHON) dv/scripts/run_tests.py --kind model --make "$(MAKE)" $(MODELS)

clean:
	rm -rf $(BUILD_DIR)

# MUTANTS names a subset of the table, MUTANT_JOBS the mutants run at once
MUTANTS ?=
MUTANT_JOBS ?= $(shell nproc)
MUTANT_ARGS = --jobs $(MUTANT_JOBS) --verilator "$(SIM_VERILATOR)" $(if $(MUTANTS),--only $(MUTANTS))

mutants:
	$(PYTHON) dv/mutants/run.py $(MUTANT_ARGS)

# The equivalence proofs alone, on fresh copies, without the tests
mutant-proofs:
	$(PYTHON) dv/mutants/run.py --proof-only $(MUTANT_ARGS)
