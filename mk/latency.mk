# Redirect-to-delivery bound: one proof per unit of the chain, plus a top-level run of the SVA

LATENCY_BUILD := $(BUILD_DIR)/latency
LATENCY_PROOFS := latency_ftq latency_icache latency_deliver
LATENCY_CHECKERS := dv/formal/latency_ftq/dmi_ftq_latency_checker.sv \
  dv/formal/latency_icache/dmi_icache_latency_checker.sv \
  dv/formal/latency_deliver/dmi_deliver_latency_checker.sv

FORMAL += $(LATENCY_PROOFS)

.PHONY: $(addprefix formal-,$(LATENCY_PROOFS)) latency-sim

# PROOFS (prove task, then the covers)
$(addprefix formal-,$(LATENCY_PROOFS)): formal-%:
	@mkdir -p $(LATENCY_BUILD)
	@status=0; for task in prove cover; do \
	  run=$(abspath $(LATENCY_BUILD))/$*_$$task; \
	  rm -rf $$run; \
	  (cd dv/formal/$* && sby -f -d $$run $*.sby $$task > $$run.log 2>&1) || status=1; \
	  grep -E 'summary: .*(returned|failed|reached|unreached|successful)|DONE' $$run.log \
	    | sed 's/^SBY [0-9:]* //'; \
	  grep -q 'DONE (PASS' $$run.log || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS formal-$*"; else echo "FAIL formal-$*"; exit 1; fi

# SIMULATION OF THE SVA
# The top-level testbench with the three latency checkers bound in, running the redirect
# latency tests. It is not part of CI because the top-level build already takes minutes.
LATENCY_SIM := $(LATENCY_BUILD)/top/obj/Vtb_top
LATENCY_SIM_SOURCES := $(shell find rtl dv/tb dv/checkers -type f \
  \( -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.f' \) 2>/dev/null)
LATENCY_SIM_TESTS := latency latency_sv39

$(LATENCY_SIM): $(LATENCY_SIM_SOURCES) $(LATENCY_CHECKERS) mk/latency.mk
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) -O2 \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_top -Mdir $(@D) -o Vtb_top -f rtl/dmi_ifu.f \
	  $(addprefix -f ,$(sort $(wildcard dv/checkers/*.f))) $(LATENCY_CHECKERS) -f dv/tb/tb.f \
	  > $(LATENCY_BUILD)/top/build.log 2>&1 || { tail -30 $(LATENCY_BUILD)/top/build.log; \
	  echo "FAIL latency-sim: Verilator build failed"; exit 1; }

latency-sim: $(LATENCY_SIM)
	@status=0; for synth in $(LATENCY_SIM_TESTS); do \
	  log=$(LATENCY_BUILD)/top/redirect_$$synth.log; \
	  $(LATENCY_SIM) +seed=1 +verilator+seed+1 +verilator+rand+reset+2 +test=top_redirect_$$synth \
	    +synth=$$synth +refetch_pct=100 +dec_ready_pct=100 +dec_stall_permille=0 \
	    +axi_align_beats +max_instr=600 +latency_min_count=300 +latency_cover \
	    > $$log 2>&1 || status=1; \
	  grep -E '^(PASS|FAIL)|%Error|target 1:' $$log; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS latency-sim"; else echo "FAIL latency-sim"; exit 1; fi
