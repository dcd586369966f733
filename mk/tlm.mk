# Reference models of the predictor tables and L1I contents, run beside each unit alone

TLM_BUILD := $(BUILD_DIR)/tlm
TLM_FILES := $(shell sed -n 's|^\(dv/.*\)|\1|p' dv/tlm/tlm.f)
TLM_VFLAGS := --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) -Irtl/include \
  -Wno-fatal -Wno-lint -Wno-style
TLM_BPU_RTL := $(shell cat rtl/common/common.f rtl/bpu/bpu.f)
TLM_ICACHE_RTL := $(shell cat rtl/common/common.f rtl/icache/icache.f) \
  rtl/itlb/dmi_pmp_check.v rtl/itlb/dmi_pma_check.v
TLM_SEED ?= 1

TLM_TESTS := bpu_random bpu_ras bpu_tables bpu_banks bpu_indirect bpu_useful bpu_epoch \
  icache_data icache_replace icache_buffer icache_reclaim
TESTS += $(addprefix tlm_,$(TLM_TESTS))

$(TLM_BUILD)/bpu/Vtb_tlm_bpu: $(TLM_BPU_RTL) $(TLM_FILES) dv/tlm/tlm.f dv/tlm/tb_tlm_bpu.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(TLM_VFLAGS) $(SIM_FAST) --top-module tb_tlm_bpu --Mdir $(@D) -o Vtb_tlm_bpu \
	  $(TLM_BPU_RTL) -f dv/tlm/tlm.f dv/tlm/tb_tlm_bpu.sv > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; echo "FAIL tlm build: see $(@D)/build.log"; exit 1; }

$(TLM_BUILD)/icache/Vtb_tlm_icache: $(TLM_ICACHE_RTL) $(TLM_FILES) dv/tlm/tlm.f dv/tlm/tb_tlm_icache.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(TLM_VFLAGS) --top-module tb_tlm_icache --Mdir $(@D) -o Vtb_tlm_icache \
	  $(TLM_ICACHE_RTL) -f dv/tlm/tlm.f dv/tlm/tb_tlm_icache.sv > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; echo "FAIL tlm build: see $(@D)/build.log"; exit 1; }

# Variant B, with forced prefetches into the buffer and the model's prefetch ports
$(TLM_BUILD)/icache_b/Vtb_tlm_icache: $(TLM_ICACHE_RTL) $(TLM_FILES) dv/tlm/tlm.f dv/tlm/tb_tlm_icache.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(TLM_VFLAGS) --top-module tb_tlm_icache -GVARIANT=1 +define+DMI_TLM_PREFETCH \
	  --Mdir $(@D) -o Vtb_tlm_icache \
	  $(TLM_ICACHE_RTL) -f dv/tlm/tlm.f dv/tlm/tb_tlm_icache.sv > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; echo "FAIL tlm build: see $(@D)/build.log"; exit 1; }

# run_tlm(test name, simulator, arguments)
# A mismatch stops the simulator, so a non-zero exit without a FAIL line is reported as one.
define run_tlm
	@echo "$(2) $(3)"
	@$(2) $(3) > $(TLM_BUILD)/$(1).log 2>&1; status=$$?; \
	  grep -v '^-' $(TLM_BUILD)/$(1).log | tail -n 12; \
	  if [ $$status -ne 0 ] && ! grep -q '^FAIL' $(TLM_BUILD)/$(1).log; then \
	    echo "FAIL $(1): simulator exited with status $$status, log $(TLM_BUILD)/$(1).log"; fi; \
	  exit $$status
endef

.PHONY: $(addprefix test-tlm_,$(TLM_TESTS))

test-tlm_bpu_random: $(TLM_BUILD)/bpu/Vtb_tlm_bpu
	$(call run_tlm,tlm_bpu_random,$<,+seed=$(TLM_SEED) +calls=4 +loops=20 +burst=100 +resets=2 +back_to_back=150 +cycles=30000)

test-tlm_bpu_ras: $(TLM_BUILD)/bpu/Vtb_tlm_bpu
	$(call run_tlm,tlm_bpu_ras,$<,+seed=$(TLM_SEED) +calls=60 +burst=200 +resets=1 +override_cover=1 +cycles=30000)

test-tlm_bpu_tables: $(TLM_BUILD)/bpu/Vtb_tlm_bpu
	$(call run_tlm,tlm_bpu_tables,$<,+seed=$(TLM_SEED) +calls=4 +regions=4 +loops=40 +ijump_refetch=300 +burst=50 +resets=1 +cycles=30000)

# Counted loops and the context kernel climb to the long-history tables, and repeated indirect
# exits add ITTAGE updates, so the updates meet lookups of the same bank.
test-tlm_bpu_banks: $(TLM_BUILD)/bpu/Vtb_tlm_bpu
	$(call run_tlm,tlm_bpu_banks,$<,+seed=$(TLM_SEED) +calls=2 +loops=60 +burst=30 +resets=1 +bank_cover=1 +cycles=80000 \
	  +counted=500 +indirect=60 +ijump_repeat=100 +kernel_trip=130 +kernel_space=10 +kernel_rounds=10 +extra_redirects=2)

# Indirect jumps whose targets follow the history, and the context kernel's jump, train
# providers in every ITTAGE table, and the P3 overrides show a wrongly trained one.
test-tlm_bpu_indirect: $(TLM_BUILD)/bpu/Vtb_tlm_bpu
	$(call run_tlm,tlm_bpu_indirect,$<,+seed=$(TLM_SEED) +calls=4 +loops=30 +counted=500 +indirect=60 +kernel_trip=130 +kernel_space=9 +kernel_rounds=8 +ijump_repeat=100 +override_cover=1 +resets=1 +cycles=60000)

# The kernel's long loop leaves only table 6 to predict its exit, and the contexts that share its
# row wear down the owner's useful field.
test-tlm_bpu_useful: $(TLM_BUILD)/bpu/Vtb_tlm_bpu
	$(call run_tlm,tlm_bpu_useful,$<,+seed=$(TLM_SEED) +calls=4 +kernel_trip=300 +kernel_space=10 +extra_redirects=0 +useful_cover=1 +resets=1 +cycles=60000)

# Every indirect exit of the kernel is redirected, also a correct one, so the contexts that share
# the last table's row fail to allocate while its owner stays useful.
test-tlm_bpu_epoch: $(TLM_BUILD)/bpu/Vtb_tlm_bpu
	$(call run_tlm,tlm_bpu_epoch,$<,+seed=$(TLM_SEED) +calls=4 +kernel_trip=115 +kernel_space=18 +kernel_pattern=2 +extra_redirects=0 +ijump_repeat=1000 +epoch_cover=1 +resets=0 +cycles=150000)

test-tlm_icache_data: $(TLM_BUILD)/icache/Vtb_tlm_icache
	$(call run_tlm,tlm_icache_data,$<,+seed=$(TLM_SEED) +conflict=6 +resets=1 +cycles=20000 +tlm_icache_replacement=0)

test-tlm_icache_replace: $(TLM_BUILD)/icache/Vtb_tlm_icache
	$(call run_tlm,tlm_icache_replace,$<,+seed=3 +conflict=6 +resets=1 +cycles=20000)

test-tlm_icache_buffer: $(TLM_BUILD)/icache_b/Vtb_tlm_icache
	$(call run_tlm,tlm_icache_buffer,$<,+seed=$(TLM_SEED) +resets=1 +cycles=20000 +hot_kib=96 +prefetch_permille=40 +tlm_icache_forced_prefetch=1)

# Prefetch bursts 100 cycles slower and frequent redirects keep every MSHR busy, so demand
# lookups reclaim, some of them an MSHR whose first beat arrives in the lookup cycle.
test-tlm_icache_reclaim: $(TLM_BUILD)/icache_b/Vtb_tlm_icache
	$(call run_tlm,tlm_icache_reclaim,$<,+seed=$(TLM_SEED) +resets=1 +cycles=40000 +hot_kib=96 +prefetch_permille=500 \
	  +prefetch_latency_extra=100 +latency_min=14 +latency_max=40 +redirect_permille=60 +arready_pct=100 \
	  +reclaim_beat_min=1 +tlm_icache_forced_prefetch=1)
