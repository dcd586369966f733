# Lint and elaboration of every shipped build

VARIANTS := 0 1
RTL_FLIST := rtl/dmi_ifu.f
SLANG ?= slang
YOSYS ?= yosys

.PHONY: lint elab $(addprefix lint-variant-,$(VARIANTS)) $(addprefix elab-variant-,$(VARIANTS))

lint: $(addprefix lint-variant-,$(VARIANTS))

$(addprefix lint-variant-,$(VARIANTS)): lint-variant-%:
	$(VERILATOR) --lint-only -Wall -f $(RTL_FLIST) --top-module dmi_ifu -GVARIANT=$*
	$(SLANG) -f $(RTL_FLIST) --top dmi_ifu -G VARIANT=$* -Wextra --error-limit=50 -Werror
	@echo "PASS lint variant $*"

elab: $(addprefix elab-variant-,$(VARIANTS))

$(addprefix elab-variant-,$(VARIANTS)): elab-variant-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/variant$*.log \
	  -p "read_slang -DSYNTHESIS -f $(RTL_FLIST) --top dmi_ifu -G VARIANT=$*; script syn/elab.ys"
	@echo "PASS elab variant $*"
