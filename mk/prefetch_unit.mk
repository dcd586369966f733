# Prefetch engine beside the L1I and miss unit: unit test

PF_UNIT_BUILD := $(BUILD_DIR)/prefetch_unit
PF_UNIT_SEED ?= 1
# A passing run takes about 37,000 cycles, so a hang ends well before the testbench's own limit
PF_UNIT_TIMEOUT ?= 150000
PF_UNIT_RTL := rtl/common/dmi_ram_1rw.v $(shell cat rtl/icache/icache.f) \
  $(shell cat rtl/prefetch/prefetch.f 2>/dev/null) rtl/itlb/dmi_pmp_check.v rtl/itlb/dmi_pma_check.v
PF_UNIT_CHECKERS := $(shell cat dv/checkers/icache.f dv/checkers/prefetch.f)
PF_UNIT_TB := dv/unit/prefetch/tb_prefetch.sv
# The L1I reference model, with its prefetch marks and events
PF_UNIT_TLM := dv/tlm/dmi_tlm_pkg.sv dv/tlm/dmi_icache_model.sv dv/tlm/dmi_icache_bind.sv

TESTS += prefetch_unit prefetch_unit_b prefetch_unit_b_events

.PHONY: test-prefetch_unit test-prefetch_unit_b test-prefetch_unit_b_events

$(PF_UNIT_BUILD)/Vtb_prefetch: $(PF_UNIT_RTL) $(PF_UNIT_CHECKERS) $(PF_UNIT_TB) $(PF_UNIT_TLM) \
    mk/prefetch_unit.mk
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
	  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL -Wno-PINCONNECTEMPTY -Irtl/include \
	  +define+DMI_TLM_PREFETCH --top-module tb_prefetch -Mdir $(@D) -o Vtb_prefetch \
	  $(PF_UNIT_RTL) $(PF_UNIT_TB) $(PF_UNIT_CHECKERS) $(PF_UNIT_TLM) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; echo "FAIL prefetch_unit: build failed, see $(@D)/build.log"; exit 1; }

test-prefetch_unit: $(PF_UNIT_BUILD)/Vtb_prefetch
	$< +seed=$(PF_UNIT_SEED) +timeout=$(PF_UNIT_TIMEOUT)

# Engine alone in variant B: fence, context and protection events
PF_EVENTS_BUILD := $(BUILD_DIR)/prefetch_events
PF_EVENTS_RTL := $(shell cat rtl/prefetch/prefetch.f 2>/dev/null) rtl/itlb/dmi_pmp_check.v \
  rtl/itlb/dmi_pma_check.v
PF_EVENTS_CHECKERS := $(shell cat dv/checkers/prefetch.f)

TESTS += prefetch_events

.PHONY: test-prefetch_events

$(PF_EVENTS_BUILD)/Vtb_pf_events: $(PF_EVENTS_RTL) $(PF_EVENTS_CHECKERS) \
    dv/unit/prefetch/tb_pf_events.sv mk/prefetch_unit.mk
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
	  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL -Irtl/include \
	  --top-module tb_pf_events -Mdir $(@D) -o Vtb_pf_events \
	  $(PF_EVENTS_RTL) dv/unit/prefetch/tb_pf_events.sv $(PF_EVENTS_CHECKERS) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; echo "FAIL prefetch_events: build failed, see $(@D)/build.log"; exit 1; }

test-prefetch_events: $(PF_EVENTS_BUILD)/Vtb_pf_events
	$<

# Variant B with the hint port. The L1I reference model has no prefetch buffer, so it stays out.
$(PF_UNIT_BUILD)_b/Vtb_prefetch: $(PF_UNIT_RTL) $(PF_UNIT_CHECKERS) $(PF_UNIT_TB) mk/prefetch_unit.mk
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
	  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL -Wno-PINCONNECTEMPTY -Irtl/include \
	  --top-module tb_prefetch -GVARIANT=1 -Mdir $(@D) -o Vtb_prefetch \
	  $(PF_UNIT_RTL) $(PF_UNIT_TB) $(PF_UNIT_CHECKERS) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; echo "FAIL prefetch_unit_b: build failed, see $(@D)/build.log"; exit 1; }

test-prefetch_unit_b: $(PF_UNIT_BUILD)_b/Vtb_prefetch
	$< +seed=$(PF_UNIT_SEED) +timeout=$(PF_UNIT_TIMEOUT)

# Clearing events and protection changes, on the same build
test-prefetch_unit_b_events: $(PF_UNIT_BUILD)_b/Vtb_prefetch
	$< +seed=$(PF_UNIT_SEED) +timeout=$(PF_UNIT_TIMEOUT) +events

# Random toggles of both CTRL enable bits under random hint ready, on the same build
TESTS += prefetch_unit_b_toggle

.PHONY: test-prefetch_unit_b_toggle

test-prefetch_unit_b_toggle: $(PF_UNIT_BUILD)_b/Vtb_prefetch
	$< +seed=$(PF_UNIT_SEED) +timeout=$(PF_UNIT_TIMEOUT) +hint_toggle
