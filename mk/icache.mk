# L1I, fetch pipeline and miss unit: unit test and MSHR proofs

ICACHE_BUILD := $(BUILD_DIR)/icache
ICACHE_SEED ?= 1
ICACHE_CYCLES ?= 20000
# A passing run takes about 28,000 cycles in variant F and 32,000 in B, so a hang ends well before the testbench's own limit
ICACHE_TIMEOUT ?= 200000
ICACHE_RTL := rtl/common/dmi_ram_1rw.v $(shell cat rtl/icache/icache.f)
ICACHE_CHECKERS := $(shell cat dv/checkers/icache.f)
ICACHE_TB := dv/unit/icache/tb_prot_stub.sv dv/unit/icache/tb_icache.sv
# The L1I reference model, bound in both variants. Its prefetches come from the testbench, which
# may ask for a line the L1I holds.
ICACHE_TLM := dv/tlm/dmi_tlm_pkg.sv dv/tlm/dmi_icache_model.sv dv/tlm/dmi_icache_bind.sv
# The unit testbench denies lines through its own PMP module, not the CSR inputs
ICACHE_TLM_ARGS := +tlm_icache_forced_prefetch=1 +tlm_icache_pmp_inputs=0

TESTS += icache_unit icache_unit_b
FORMAL += mshr mshr_b fencei fencei_b

.PHONY: test-icache_unit test-icache_unit_b formal-mshr formal-mshr_b formal-fencei formal-fencei_b

$(ICACHE_BUILD)/unit/Vtb_icache: $(ICACHE_RTL) $(ICACHE_CHECKERS) $(ICACHE_TB) $(ICACHE_TLM)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
	  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL -Wno-PINCONNECTEMPTY -Irtl/include \
	  +define+DMI_TLM_PREFETCH --top-module tb_icache -Mdir $(@D) -o Vtb_icache \
	  $(ICACHE_RTL) $(ICACHE_TB) $(ICACHE_CHECKERS) $(ICACHE_TLM)

test-icache_unit: $(ICACHE_BUILD)/unit/Vtb_icache
	$< +seed=$(ICACHE_SEED) +cycles=$(ICACHE_CYCLES) +timeout=$(ICACHE_TIMEOUT) $(ICACHE_TLM_ARGS)

# Variant B: forced prefetches fill the prefetch buffer and move on first use
$(ICACHE_BUILD)/unit_b/Vtb_icache: $(ICACHE_RTL) $(ICACHE_CHECKERS) $(ICACHE_TB) $(ICACHE_TLM)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
	  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDSIGNAL -Wno-PINCONNECTEMPTY -Irtl/include \
	  +define+DMI_TLM_PREFETCH --top-module tb_icache -GVARIANT=1 -Mdir $(@D) -o Vtb_icache \
	  $(ICACHE_RTL) $(ICACHE_TB) $(ICACHE_CHECKERS) $(ICACHE_TLM)

test-icache_unit_b: $(ICACHE_BUILD)/unit_b/Vtb_icache
	$< +seed=$(ICACHE_SEED) +cycles=$(ICACHE_CYCLES) +timeout=$(ICACHE_TIMEOUT) $(ICACHE_TLM_ARGS)

# PLRU trees alone against the touch rule of the L1I note
TESTS += icache_plru

.PHONY: test-icache_plru

$(ICACHE_BUILD)/plru/Vtb_ic_plru: rtl/icache/dmi_ic_plru.v dv/unit/icache/tb_ic_plru.sv
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) -Irtl/include \
	  --top-module tb_ic_plru -Mdir $(@D) -o Vtb_ic_plru $^

test-icache_plru: $(ICACHE_BUILD)/plru/Vtb_ic_plru
	$< +seed=$(ICACHE_SEED)

# Prefetched marks, event registers and backlogs against the event rules of the prefetch note
TESTS += icache_events

.PHONY: test-icache_events

ICACHE_EVENTS_SRCS := rtl/icache/dmi_ic_mark.v rtl/icache/dmi_event_backlog.v \
  rtl/icache/dmi_ic_events.v dv/checkers/dmi_event_backlog_checker.sv dv/unit/icache/tb_ic_events.sv

$(ICACHE_BUILD)/events/Vtb_ic_events: $(ICACHE_EVENTS_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) -Irtl/include \
	  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --top-module tb_ic_events -Mdir $(@D) -o Vtb_ic_events \
	  $(ICACHE_EVENTS_SRCS)

test-icache_events: $(ICACHE_BUILD)/events/Vtb_ic_events
	$< +seed=$(ICACHE_SEED)

# One MSHR per line and one response per request: a k-induction proof and its covers
MSHR_TASKS_mshr := variant_f cover_f
MSHR_TASKS_mshr_b := variant_b cover_b

formal-mshr formal-mshr_b: formal-%:
	@mkdir -p $(ICACHE_BUILD)/formal
	@status=0; for task in $(MSHR_TASKS_$*); do \
	  run=$(abspath $(ICACHE_BUILD))/formal/$*_$$task; rm -rf $$run; \
	  (cd dv/formal/mshr && TMPDIR=/tmp sby -f -d $$run mshr.sby $$task > $$run.log 2>&1) || status=1; \
	  grep -E 'summary: .*(returned|failed|reached|unreached)|DONE' $$run.log; \
	  grep -q 'DONE (PASS' $$run.log || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS formal-$*"; else echo "FAIL formal-$*"; exit 1; fi

# No stale line after fence.i, on the whole L1I: a bounded proof and its covers
FENCEI_TASKS_fencei := variant_f cover_f
FENCEI_TASKS_fencei_b := variant_b cover_b

formal-fencei formal-fencei_b: formal-%:
	@mkdir -p $(ICACHE_BUILD)/formal
	@status=0; for task in $(FENCEI_TASKS_$*); do \
	  run=$(abspath $(ICACHE_BUILD))/formal/$*_$$task; rm -rf $$run; \
	  (cd dv/formal/fencei && TMPDIR=/tmp sby -f -d $$run fencei.sby $$task > $$run.log 2>&1) || status=1; \
	  grep -E 'summary: .*(returned|failed|reached|unreached)|DONE' $$run.log; \
	  grep -q 'DONE (PASS' $$run.log || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS formal-$*"; else echo "FAIL formal-$*"; exit 1; fi
