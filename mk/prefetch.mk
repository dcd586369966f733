# Prefetch engine: page-rule proof at 8 FTQ entries

PREFETCH_BUILD := $(BUILD_DIR)/prefetch
PREFETCH_FORMAL_SRC := dv/formal/prefetch/prefetch.sby dv/formal/prefetch/prefetch_formal.sv \
  rtl/prefetch/dmi_prefetch.v rtl/prefetch/dmi_pf_lead.v rtl/prefetch/dmi_pf_hint.v \
  rtl/itlb/dmi_pmp_check.v rtl/itlb/dmi_pma_check.v rtl/include/dmi_defs.vh

FORMAL += prefetch
.PHONY: formal-prefetch
formal-prefetch: $(PREFETCH_FORMAL_SRC)
	@mkdir -p $(PREFETCH_BUILD)/formal
	@rm -rf $(PREFETCH_BUILD)/formal/prove $(PREFETCH_BUILD)/formal/cover
	@status=0; for task in prove cover; do \
	  (cd dv/formal/prefetch && sby -f prefetch.sby -d $(abspath $(PREFETCH_BUILD))/formal/$$task $$task \
	    > $(abspath $(PREFETCH_BUILD))/formal/$$task.log 2>&1) || status=1; \
	  grep -E 'summary: .*(returned|failed|reached|unreached)|DONE' $(PREFETCH_BUILD)/formal/$$task.log; \
	  grep -q 'DONE (PASS' $(PREFETCH_BUILD)/formal/$$task.log || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS formal-prefetch"; else echo "FAIL formal-prefetch"; exit 1; fi
