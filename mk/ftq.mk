# Fetch target queue: unit tests and proofs

FTQ_BUILD := $(BUILD_DIR)/ftq
FTQ_RTL := rtl/common/dmi_ram_1r1w.v rtl/ftq/dmi_ftq.v
FTQ_CHECKERS := $(shell cat dv/checkers/ftq.f)
FTQ_TB := dv/unit/ftq/tb_ftq.sv
FTQ_SEEDS ?= 1 2 3
FTQ_CYCLES ?= 100000

# TESTBENCH BUILDS (entries, index width)
define ftq_sim_rule
$(FTQ_BUILD)/sim$(1)/tb_ftq: $(FTQ_RTL) $(FTQ_CHECKERS) $(FTQ_TB) rtl/include/dmi_defs.vh \
    dv/checkers/ftq.f
	@mkdir -p $(FTQ_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl/include -j $(JOBS) \
	  --build-jobs $(JOBS) $$(SIM_FAST) --top-module tb_ftq -GFTQ_ENTRIES=$(1) -GFTQ_IDX_W=$(2) \
	  -Mdir $(FTQ_BUILD)/sim$(1) -o tb_ftq $(FTQ_RTL) -f dv/checkers/ftq.f $(FTQ_TB) \
	  > $(FTQ_BUILD)/sim$(1).log 2>&1 || { cat $(FTQ_BUILD)/sim$(1).log; exit 1; }
endef

$(eval $(call ftq_sim_rule,64,6))
$(eval $(call ftq_sim_rule,8,3))

# TESTS (name, entries, plusargs)
define ftq_test_rule
TESTS += ftq_$(1)
.PHONY: test-ftq_$(1)
test-ftq_$(1): $(FTQ_BUILD)/sim$(2)/tb_ftq
	@status=0; for seed in $(FTQ_SEEDS); do \
	  log=$(FTQ_BUILD)/$(1)_$$$$seed.log; \
	  $(FTQ_BUILD)/sim$(2)/tb_ftq +seed=$$$$seed +cycles=$(FTQ_CYCLES) $(3) > $$$$log 2>&1 \
	    || status=1; \
	  grep -E '^(PASS|FAIL|ERROR)|%Error|%Fatal' $$$$log | head -20; \
	  grep -q '^PASS' $$$$log || status=1; \
	done; \
	if [ $$$$status -eq 0 ]; then echo "PASS ftq_$(1)"; else echo "FAIL ftq_$(1)"; exit 1; fi
endef

$(eval $(call ftq_test_rule,random64,64,))
$(eval $(call ftq_test_rule,random8,8,))
$(eval $(call ftq_test_rule,full64,64,+full=1))
$(eval $(call ftq_test_rule,full8,8,+full=1))

# PROOF AT EIGHT ENTRIES (k-induction, then reachability of the covers)
FTQ_FORMAL_SRC := dv/formal/ftq/ftq.sby dv/formal/ftq/ftq_formal.sv dv/formal/ftq/dmi_ftq_props.sv \
  dv/checkers/dmi_ftq_shadow.sv rtl/ftq/dmi_ftq.v rtl/common/dmi_ram_1r1w.v rtl/include/dmi_defs.vh

FORMAL += ftq
.PHONY: formal-ftq
formal-ftq: $(FTQ_FORMAL_SRC)
	@mkdir -p $(FTQ_BUILD)/formal
	@rm -rf $(FTQ_BUILD)/formal/prove $(FTQ_BUILD)/formal/cover
	@status=0; for task in prove cover; do \
	  (cd dv/formal/ftq && sby -f ftq.sby -d $(abspath $(FTQ_BUILD))/formal/$$task $$task \
	    > $(abspath $(FTQ_BUILD))/formal/$$task.log 2>&1) || status=1; \
	  grep -E 'summary: .*(returned|failed|reached|unreached)|DONE' $(FTQ_BUILD)/formal/$$task.log; \
	  grep -q 'DONE (PASS' $(FTQ_BUILD)/formal/$$task.log || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS formal-ftq"; else echo "FAIL formal-ftq"; exit 1; fi
