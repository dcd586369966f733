# ITLB, PMP and PMA unit tests

ITLB_BUILD := $(BUILD_DIR)/itlb
ITLB_VFLAGS := --binary --timing --assert --unroll-count 4 -j $(JOBS) --build-jobs $(JOBS) -Irtl/include
ITLB_PMP_CONFIGS ?= 1500

TESTS += itlb_pmp_pma

.PHONY: test-itlb_pmp_pma

# The test makes all its checks even after a failure, so mutant copies are optimized too
test-itlb_pmp_pma:
	@mkdir -p $(ITLB_BUILD)
	$(VERILATOR) $(ITLB_VFLAGS) -MAKEFLAGS OPT_FAST=-O1 $(SIM_SPLIT) --top-module tb_pmp_pma -Mdir $(ITLB_BUILD)/pmp_pma \
	  dv/unit/itlb/tb_pmp_pma.sv rtl/itlb/dmi_pmp_check.v rtl/itlb/dmi_pma_check.v
	$(ITLB_BUILD)/pmp_pma/Vtb_pmp_pma +configs=$(ITLB_PMP_CONFIGS)

ITLB_TRAFFIC ?= 3000

TESTS += itlb_tlb

.PHONY: test-itlb_tlb

test-itlb_tlb:
	@mkdir -p $(ITLB_BUILD)
	$(VERILATOR) $(ITLB_VFLAGS) --top-module tb_itlb -Mdir $(ITLB_BUILD)/tlb \
	  dv/unit/itlb/tb_itlb.sv -f rtl/itlb/itlb.f -f dv/checkers/itlb.f
	$(ITLB_BUILD)/tlb/Vtb_itlb +traffic=$(ITLB_TRAFFIC)

FORMAL += itlb_walk

.PHONY: formal-itlb_walk

# Unbounded proof (abc pdr) at four entries
formal-itlb_walk:
	@mkdir -p $(ITLB_BUILD)/formal
	cd dv/formal/itlb_walk && sby -f -d $(abspath $(ITLB_BUILD))/formal/itlb_walk itlb_walk.sby
	@if grep -q "DONE (PASS" $(ITLB_BUILD)/formal/itlb_walk/logfile.txt; then \
	  echo "PASS formal itlb_walk"; else echo "FAIL formal itlb_walk"; exit 1; fi
