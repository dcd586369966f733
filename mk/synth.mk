# Synthesis and layout through the OpenROAD flow (outside CI)

SYNTH_CORES ?= 2

# SYNTH_VARIANT 0 is variant F, 1 is variant B
SYNTH_VARIANT ?= 0
SYNTH_WORK = $(abspath $(BUILD_DIR)/syn$(if $(filter 1,$(SYNTH_VARIANT)),_b))
SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7/dmi_ifu/base
SYNTH_REPORTS = $(SYNTH_WORK)/reports/asap7/dmi_ifu/base
ORFS_MAKE = nice $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) DMI_ROOT=$(CURDIR) \
  WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES) DMI_VARIANT=$(SYNTH_VARIANT)

.PHONY: synth synth-timing pnr check-flow

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FAIL synth: no flow in FLOW_HOME"; exit 1; }

# The flow does not see changes to headers or to the configuration, so
# every run starts synthesis afresh.
synth: check-flow
	$(ORFS_MAKE) clean_synth
	$(ORFS_MAKE) synth || { echo "FAIL synth: synthesis stopped"; exit 1; }
	$(MAKE) --no-print-directory synth-timing

synth-timing: check-flow
	@rm -f $(SYNTH_REPORTS)/synth_summary.dat
	$(ORFS_MAKE) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=1_4_timing \
	  > /dev/null || { echo "FAIL synth: timing stopped"; exit 1; }
	@set -o pipefail; $(PYTHON) syn/summary.py $(SYNTH_REPORTS)/synth_summary.dat \
	  $(SYNTH_RESULTS)/mem.json | tee $(SYNTH_REPORTS)/synth_summary.txt

pnr: check-flow
	$(ORFS_MAKE) route
	$(ORFS_MAKE) finish
