# Synthesis and layout through the OpenROAD flow (outside CI)

SYNTH_CORES ?= $(shell nproc)
ORFS_MAKE = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) DMI_ROOT=$(CURDIR) \
  WORK_HOME=$(abspath $(BUILD_DIR)/syn) NUM_CORES=$(SYNTH_CORES)

.PHONY: synth pnr

synth:
	@test -n "$(FLOW_HOME)" || { echo "FAIL FLOW_HOME is not set"; exit 1; }
	$(ORFS_MAKE) synth
	$(ORFS_MAKE) floorplan
	@echo "PASS synth: reports in $(BUILD_DIR)/syn/reports/asap7/dmi_ifu/base"

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FAIL FLOW_HOME is not set"; exit 1; }
	$(ORFS_MAKE) route
	$(ORFS_MAKE) finish
