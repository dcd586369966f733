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

# UNIT LAYOUT
# Each unit is laid out as its own top level. Units past about 40,000 cells
# run with reduced parameters, so that each routes in about an hour.
PNR_UNITS = dmi_fence_mon dmi_prefetch dmi_itlb dmi_icache dmi_deliver dmi_ftq dmi_bpu
PNR_DESIGN ?= $(PNR_UNITS)
PNR_CORES ?= 2
PNR_WORK = $(abspath $(BUILD_DIR)/pnr)

PNR_PARAMS_dmi_fence_mon = VARIANT 0
PNR_PARAMS_dmi_prefetch = VARIANT 1
PNR_PARAMS_dmi_itlb = ITLB_ENTRIES 16
PNR_PARAMS_dmi_icache = VARIANT 1 MSHR_COUNT 4 PF_MSHR_CAP 3
PNR_PARAMS_dmi_deliver = FTQ_ENTRIES 16 FTQ_IDX_W 4
PNR_PARAMS_dmi_ftq = FTQ_ENTRIES 16 FTQ_IDX_W 4
PNR_PARAMS_dmi_bpu = FTQ_ENTRIES 16 FTQ_IDX_W 4

PNR_MAKE = nice $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) DMI_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES) \
  WORK_HOME=$(PNR_WORK)/$* DMI_DESIGN=$* DMI_TOP_PARAMS="$(PNR_PARAMS_$*)"

.PHONY: $(addprefix pnr-,$(PNR_UNITS)) pnr-summary

# A unit whose flow stops still goes to the summary, which fails it there
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: check-flow
	$(PNR_MAKE) clean_all
	$(PNR_MAKE) finish || echo "FAIL pnr $*: flow stopped"
	$(PNR_MAKE) run RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=6_9_pnr_summary \
	  > /dev/null || echo "FAIL pnr $*: report stopped"

pnr-summary:
	$(PYTHON) syn/pnr_summary.py $(foreach unit,$(PNR_DESIGN),$(PNR_WORK)/$(unit))

pnr: check-flow
	for unit in $(PNR_DESIGN); do $(MAKE) --no-print-directory pnr-$$unit; done
	$(MAKE) --no-print-directory pnr-summary
