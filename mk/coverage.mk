# Line, branch and cover point coverage of the RTL over every test

# make test builds every test under $(COVERAGE_BUILD) with COVERAGE_VERILATOR and records each
# verdict and data file there, and make coverage merges and checks that data. It runs the
# tests again only when the sources have changed since, or a test is missing from the record.

COVERAGE_BUILD := $(BUILD_DIR)/cov
COVERAGE_MIN ?= 90
COVERAGE_TIMEOUT ?= 3600

# The file hooks $finish and $stop so that every run, failing ones included, writes its own
# data file under DMI_COVERAGE_DIR. Every fragment builds with $(VERILATOR), so no fragment
# needs a coverage option of its own. The configuration file keeps line coverage out of dv/.
COVERAGE_VERILATOR := $(SIM_VERILATOR) --coverage-line --coverage-user \
  -CFLAGS -DVL_USER_FINISH -CFLAGS -DVL_USER_STOP $(CURDIR)/dv/coverage/coverage_file.cpp \
  $(CURDIR)/dv/coverage/coverage.vlt

# programs only checks the QEMU traces, and the top-level tests build the programs they run
COVERAGE_TESTS = $(filter-out programs,$(TESTS))

.PHONY: coverage coverage-report

coverage:
	$(PYTHON) dv/coverage/coverage.py --build $(COVERAGE_BUILD) --make "$(MAKE)" \
	  --verilator "$(COVERAGE_VERILATOR)" --timeout $(COVERAGE_TIMEOUT) --min $(COVERAGE_MIN) \
	  $(COVERAGE_TESTS)

# Report again from the data of the last run, for example after an exclusion changes
coverage-report:
	$(PYTHON) dv/coverage/coverage.py --build $(COVERAGE_BUILD) --min $(COVERAGE_MIN) --report-only
