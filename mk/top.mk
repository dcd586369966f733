# Top-level testbench: one Verilator build shared by every top-level test

TOP_DIR := $(BUILD_DIR)/top
TOP_OBJ := $(TOP_DIR)/obj
TOP_MAIN_SIM := $(TOP_OBJ)/Vtb_top
TOP_SELFTEST_OBJ := $(TOP_DIR)/selftest
TOP_SELFTEST_SIM := $(TOP_SELFTEST_OBJ)/Vtb_top
# TOP_SELF=1 runs every top-level test on the behavioural IFU instead of the RTL
TOP_SIM := $(if $(TOP_SELF),$(TOP_SELFTEST_SIM),$(TOP_MAIN_SIM))
TOP_CHECKERS := $(sort $(wildcard dv/checkers/*.f))
TOP_SOURCES := $(shell find rtl dv/tb dv/tlm $(wildcard dv/checkers) -type f \
  \( -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.svh' -o -name '*.f' \) 2>/dev/null)

# Short runs in CI; TOP_INSTR=0 replays every trace in full
TOP_INSTR ?= 20000
TOP_SEED ?= 1
TOP_ARGS ?=
TOP_PROGRAMS := callgraph callgraph512 interp recursion rvc vm_sv39 vm_sv48 pagecross pmpfault
TOP_DIRECTED := redirect_latency redirect_latency_sv39 redirect_latency_traffic reset_traffic \
  reset_traffic_vm reset_one_cycle fence_i_inflight sfence_inflight ftq_full dec_ready_low l2_errors \
  ubtb_loop mbtb_loop cut_loop arready_high ittage_override ittage_itlb \
  ras_wrongpath

TOP_RUN = $(TOP_SIM) +seed=$(TOP_SEED) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2

TESTS += $(addprefix top_,$(TOP_PROGRAMS) $(TOP_DIRECTED))

.PHONY: top-build top-selftest $(addprefix test-top_,$(TOP_PROGRAMS) $(TOP_DIRECTED))

top-build: $(TOP_MAIN_SIM)

$(TOP_MAIN_SIM): $(TOP_SOURCES) mk/top.mk
	@mkdir -p $(TOP_OBJ)
	@echo "building $@, log $(TOP_DIR)/build.log"
	@$(VERILATOR) --binary --timing --assert -j 2 --build-jobs 2 -O2 \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_top -Mdir $(TOP_OBJ) -o Vtb_top \
	  -f rtl/dmi_ifu.f $(addprefix -f ,$(TOP_CHECKERS)) -f dv/tlm/bpu.f -f dv/tb/tb.f \
	  > $(TOP_DIR)/build.log 2>&1 || { tail -30 $(TOP_DIR)/build.log; \
	  echo "FAIL top-build: Verilator build failed, see $(TOP_DIR)/build.log"; exit 1; }

# run_top(test name, arguments)
TOP_LOG = $(TOP_DIR)/$(1)$(if $(TOP_SELF),.self).log
define run_top
	@mkdir -p $(TOP_DIR)
	@echo "$(TOP_RUN) +test=$(1) $(2) $(TOP_ARGS)"
	@$(TOP_RUN) +test=$(1) $(2) $(TOP_ARGS) > $(TOP_LOG) 2>&1; status=$$?; \
	  grep -v '^@' $(TOP_LOG) | tail -40; \
	  if [ $$status -ne 0 ] && ! grep -q '^FAIL' $(TOP_LOG); then \
	    echo "FAIL $(1): simulator exited with status $$status, log $(TOP_LOG)"; fi; \
	  exit $$status
endef

# PROGRAMS
define top_program_rule
test-top_$(1): $(TOP_SIM) programs-$(1)
	$$(call run_top,top_$(1),+program=$(PROGRAMS_DIR)/$(1)/$(1) +max_instr=$(TOP_INSTR))
endef
$(foreach program,$(TOP_PROGRAMS),$(eval $(call top_program_rule,$(program))))

# DIRECTED TESTS
TOP_LATENCY_ARGS := +refetch_pct=100 +dec_ready_pct=100 +dec_stall_permille=0 +axi_align_beats

test-top_redirect_latency: $(TOP_SIM)
	$(call run_top,top_redirect_latency,+synth=latency $(TOP_LATENCY_ARGS) \
	  +max_instr=600 +latency_min_count=300 +latency_cover)

test-top_redirect_latency_sv39: $(TOP_SIM)
	$(call run_top,top_redirect_latency_sv39,+synth=latency_sv39 $(TOP_LATENCY_ARGS) \
	  +max_instr=600 +latency_min_count=300 +latency_cover)

test-top_redirect_latency_traffic: $(TOP_SIM) programs-callgraph
	$(call run_top,top_redirect_latency_traffic,+program=$(PROGRAMS_DIR)/callgraph/callgraph \
	  +refetch_pct=5 +dec_ready_pct=100 +dec_stall_permille=0 +axi_align_beats \
	  +max_instr=$(TOP_INSTR) +latency_min_count=20)

test-top_reset_traffic: $(TOP_SIM) programs-callgraph
	$(call run_top,top_reset_traffic,+program=$(PROGRAMS_DIR)/callgraph/callgraph \
	  +resets=4 +max_instr=$(TOP_INSTR))

test-top_reset_traffic_vm: $(TOP_SIM) programs-vm_sv39
	$(call run_top,top_reset_traffic_vm,+program=$(PROGRAMS_DIR)/vm_sv39/vm_sv39 \
	  +resets=4 +reset_gap_min=200 +reset_gap_max=1500 +max_instr=$(TOP_INSTR))

test-top_reset_one_cycle: $(TOP_SIM) programs-pagecross
	$(call run_top,top_reset_one_cycle,+program=$(PROGRAMS_DIR)/pagecross/pagecross \
	  +reset_cycles=1 +resets=3 +reset_gap_min=200 +reset_gap_max=1000 +max_instr=$(TOP_INSTR))

test-top_fence_i_inflight: $(TOP_SIM)
	$(call run_top,top_fence_i_inflight,+synth=bigloop +smc=30 +max_instr=$(TOP_INSTR))

test-top_sfence_inflight: $(TOP_SIM)
	$(call run_top,top_sfence_inflight,+synth=bigloop_sv39 +remap=30 +max_instr=$(TOP_INSTR))

test-top_ftq_full: $(TOP_SIM) programs-interp
	$(call run_top,top_ftq_full,+program=$(PROGRAMS_DIR)/interp/interp +ftq_fill=5 \
	  +dec_ready_pct=100 +max_instr=$(TOP_INSTR))

test-top_dec_ready_low: $(TOP_SIM) programs-rvc
	$(call run_top,top_dec_ready_low,+program=$(PROGRAMS_DIR)/rvc/rvc +dec_ready_pct=15 \
	  +dec_stall_permille=30 +max_instr=$(TOP_INSTR))

test-top_l2_errors: $(TOP_SIM) programs-callgraph
	$(call run_top,top_l2_errors,+program=$(PROGRAMS_DIR)/callgraph/callgraph \
	  +axi_error_permille=30 +tlb_spurious_permille=5 +max_instr=$(TOP_INSTR))

test-top_ubtb_loop: $(TOP_SIM)
	$(call run_top,top_ubtb_loop,+synth=ubtb +dec_ready_pct=100 +dec_stall_permille=0 \
	  +commit_pct=100 +taken_warmup=2000 +taken_window=2000 +taken_limit_milli=1000 \
	  +max_instr=20000)

test-top_mbtb_loop: $(TOP_SIM)
	$(call run_top,top_mbtb_loop,+synth=mbtb +dec_ready_pct=100 +dec_stall_permille=0 \
	  +commit_pct=100 +taken_warmup=4000 +taken_window=2000 +taken_limit_milli=2000 \
	  +max_instr=20000)

test-top_ittage_override: $(TOP_SIM) programs-interp
	$(call run_top,top_ittage_override,+program=$(PROGRAMS_DIR)/interp/interp \
	  +override_min_count=50 +max_instr=$(TOP_INSTR))

test-top_ittage_itlb: $(TOP_SIM) programs-ittage_itlb
	$(call run_top,top_ittage_itlb,+program=$(PROGRAMS_DIR)/ittage_itlb/ittage_itlb \
	  +override_min_count=50 +override_walk_min_count=50 +max_instr=$(TOP_INSTR))

test-top_ras_wrongpath: $(TOP_SIM) programs-ras_wrongpath
	$(call run_top,top_ras_wrongpath,+program=$(PROGRAMS_DIR)/ras_wrongpath/ras_wrongpath \
	  +ras_drop_min=1 +ret_redirect_max=10 +max_instr=$(TOP_INSTR))

# Two blocks per taken jump, the first cut after its second branch: no bubble
test-top_cut_loop: $(TOP_SIM)
	$(call run_top,top_cut_loop,+synth=cut +dec_ready_pct=100 +dec_stall_permille=0 \
	  +commit_pct=100 +taken_warmup=2000 +taken_window=2000 +taken_limit_milli=2000 \
	  +max_instr=40000)

test-top_arready_high: $(TOP_SIM)
	$(call run_top,top_arready_high,+synth=bigloop +axi_arready_pct=100 +dec_ready_pct=100 \
	  +dec_stall_permille=0 +t4_min_count=100 +max_instr=$(TOP_INSTR))

# TESTBENCH SELF-TEST
# The same testbench around a behavioural IFU that predicts fall-through, to check the
# environment without the RTL. Not part of CI.
$(TOP_SELFTEST_SIM): $(wildcard dv/tb/*.sv) dv/tb/tb.f mk/top.mk
	@mkdir -p $(TOP_SELFTEST_OBJ)
	@echo "building $@, log $(TOP_DIR)/selftest.log"
	@$(VERILATOR) --binary --timing --assert -j 2 --build-jobs 2 -O2 -DTB_SELFTEST \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_top -Mdir $(TOP_SELFTEST_OBJ) \
	  -o Vtb_top -f dv/tb/tb.f dv/tb/tb_ifu_model.sv > $(TOP_DIR)/selftest.log 2>&1 \
	  || { tail -30 $(TOP_DIR)/selftest.log; exit 1; }

top-selftest: $(TOP_SELFTEST_SIM)
