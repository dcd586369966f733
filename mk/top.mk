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
  reset_traffic_vm reset_one_cycle fence_i_inflight sfence_inflight ftq_full ftq_full_refill \
  dec_ready_low l2_errors \
  ubtb_loop mbtb_loop cut_loop arready_high redirect_flushed_prefetch t4_prefetch_busy \
  ittage_override ittage_itlb ras_wrongpath override_first far_dispatch redirect_f2_miss \
  fence_i_own_cycle fence_i_stale_set fence_i_window correct_long rvc_correct_long \
  redirect_latency_backpressure t4_fill_set redirect_exit_first_line redirect_exit_first_page \
  redirect_last_halfword move_chain lead_pair p2_first_line p2_last_halfword p2_uncached_line \
  p2_first_page short_fault_lane p2_after_f0 short_target_ar short_target_fill
# Tests of two runs each, with rules of their own below
TOP_PAIRED := hint_ready_low target3

# Variant B builds the same testbench around dmi_ifu with VARIANT=1 into its own folder,
# and its tests carry the prefix top_b_
TOP_B_DIR := $(BUILD_DIR)/top_b
TOP_B_OBJ := $(TOP_B_DIR)/obj
TOP_B_SIM := $(TOP_B_OBJ)/Vtb_top

TOP_TESTS := $(TOP_PROGRAMS) $(TOP_DIRECTED)

# Log folders, moved per seed by make top-seeds
TOP_LOGS ?= $(TOP_DIR)
TOP_B_LOGS ?= $(TOP_B_DIR)

TESTS += $(addprefix top_,$(TOP_TESTS) $(TOP_PAIRED)) $(addprefix top_b_,$(TOP_TESTS) $(TOP_PAIRED))

.PHONY: top-build top-build-b top-selftest target3 top-full $(addprefix test-top_,$(TOP_TESTS) $(TOP_PAIRED)) \
  $(addprefix test-top_b_,$(TOP_TESTS) $(TOP_PAIRED))

top-build: $(TOP_MAIN_SIM)
top-build-b: $(TOP_B_SIM)

# top_build(object folder, log, variant)
# Both reference models are bound, the L1I one with its prefetch ports, because the L1I here
# has the engine behind it.
define top_build
	@mkdir -p $(1)
	@echo "building $@, log $(2)"
	@$(VERILATOR) --binary --timing --assert -j 2 --build-jobs 2 -O2 $(SIM_FAST) \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_top -GVARIANT=$(3) -Mdir $(1) -o Vtb_top +define+DMI_TLM_PREFETCH \
	  -f rtl/dmi_ifu.f $(addprefix -f ,$(TOP_CHECKERS)) -f dv/tlm/tlm.f -f dv/tb/tb.f \
	  > $(2) 2>&1 || { tail -30 $(2); \
	  echo "FAIL top-build: Verilator build failed, see $(2)"; exit 1; }
endef

$(TOP_MAIN_SIM): $(TOP_SOURCES) mk/top.mk
	$(call top_build,$(TOP_OBJ),$(TOP_DIR)/build.log,0)

$(TOP_B_SIM): $(TOP_SOURCES) mk/top.mk
	$(call top_build,$(TOP_B_OBJ),$(TOP_B_DIR)/build.log,1)

# run_top(test name, arguments, simulator, log folder)
TOP_LOG = $(4)/$(1)$(if $(TOP_SELF),.self).log
define run_top
	@mkdir -p $(4)
	@echo "$(3) +seed=$(TOP_SEED) +test=$(1) $(2) $(TOP_ARGS)"
	@$(3) +seed=$(TOP_SEED) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 \
	  +test=$(1) $(2) $(TOP_ARGS) > $(TOP_LOG) 2>&1; status=$$?; \
	  grep -v '^@' $(TOP_LOG) | tail -40; \
	  if [ $$status -ne 0 ] && ! grep -q '^FAIL' $(TOP_LOG); then \
	    echo "FAIL $(1): simulator exited with status $$status, log $(TOP_LOG)"; fi; \
	  exit $$status
endef

# PROGRAMS
$(foreach program,$(TOP_PROGRAMS),$(eval TOP_NEEDS_$(program) := programs-$(program)))
$(foreach program,$(TOP_PROGRAMS),$(eval TOP_ARGS_$(program) := \
  +program=$(PROGRAMS_DIR)/$(program)/$(program) +max_instr=$(TOP_INSTR)))

# DIRECTED TESTS
TOP_LATENCY_ARGS := +refetch_pct=100 +dec_ready_pct=100 +dec_stall_permille=0 +axi_align_beats

TOP_ARGS_redirect_latency := +synth=latency $(TOP_LATENCY_ARGS) \
  +max_instr=600 +latency_min_count=300 +latency_cover

TOP_ARGS_redirect_latency_sv39 := +synth=latency_sv39 $(TOP_LATENCY_ARGS) \
  +max_instr=600 +latency_min_count=300 +latency_cover

# Decode mostly stalled between redirects, so that the instruction buffer, D1 and its skid
# entry are full when a redirect comes, and ready for 8 cycles after each, so that it counts
TOP_ARGS_redirect_latency_backpressure := +synth=latency +refetch_pct=100 +dec_ready_pct=30 \
  +dec_stall_permille=20 +dec_ready_after_redirect=8 +axi_align_beats +max_instr=600 \
  +latency_min_count=300

# The two tests of target 1 under refill traffic measure about 2,200 redirects in 20,000
# instructions. CI stops them after 5,000, and make top-full runs TOP_INSTR.
TOP_TRAFFIC_INSTR ?= 5000
TOP_NEEDS_redirect_latency_traffic := programs-callgraph
TOP_ARGS_redirect_latency_traffic := +program=$(PROGRAMS_DIR)/callgraph/callgraph \
  +refetch_pct=5 +dec_ready_pct=100 +dec_stall_permille=0 +axi_align_beats \
  +max_instr=$(TOP_TRAFFIC_INSTR) +latency_min_count=20

TOP_NEEDS_reset_traffic := programs-callgraph
TOP_ARGS_reset_traffic := +program=$(PROGRAMS_DIR)/callgraph/callgraph \
  +resets=4 +max_instr=$(TOP_INSTR)

TOP_NEEDS_reset_traffic_vm := programs-vm_sv39
TOP_ARGS_reset_traffic_vm := +program=$(PROGRAMS_DIR)/vm_sv39/vm_sv39 \
  +resets=4 +reset_gap_min=200 +reset_gap_max=1500 +max_instr=$(TOP_INSTR)

TOP_NEEDS_reset_one_cycle := programs-pagecross
TOP_ARGS_reset_one_cycle := +program=$(PROGRAMS_DIR)/pagecross/pagecross \
  +reset_cycles=1 +resets=3 +reset_gap_min=200 +reset_gap_max=1000 +max_instr=$(TOP_INSTR)

TOP_ARGS_fence_i_inflight := +synth=bigloop +smc=30 +max_instr=$(TOP_INSTR)

TOP_ARGS_sfence_inflight := +synth=bigloop_sv39 +remap=30 +max_instr=$(TOP_INSTR)

# Each code rewrite's fence.i waits for a cycle in which F2 starts a refill (or in variant B,
# every other one, a move), so that the record is stale from its first cycle
TOP_ARGS_fence_i_own_cycle := +synth=bigloop +smc=40 +fence_align +max_instr=$(TOP_INSTR) \
  +stale_refill_min=10 +stale_move_min=5

# Code rewrites while misses and prefetches hold the ways of one set. The rewrites start
# after 2,000 instructions, once prediction follows the ring, and come one after each refetch.
# Each fence.i is held until four lines of set 0 are in flight, and prefetch bursts take 200
# more cycles so that the lines prefetched after one fence.i are still in flight at the next.
TOP_ARGS_fence_i_stale_set := +synth=set_chain +smc=40 +smc_after=2000 +smc_pct=100 \
  +fence_set_lines=4 +axi_prefetch_extra=200 +max_instr=$(TOP_INSTR) \
  +stale_set_min=5 +stale_t4_min=1

# A program that rewrites two regions of code, each followed by a fence.i. The fence is held
# until F2 misses in the cycle of a last R beat, a move start or a buffer refill, or with one
# of them in the cycle after, while the L2 holds last beats for up to 30 cycles so that one is
# at hand. Each case must occur at least 10 times in the 300 fences.
TOP_NEEDS_fence_i_window := programs-fence_window
TOP_ARGS_fence_i_window := +program=$(PROGRAMS_DIR)/fence_window/fence_window +code_from_trace \
  +fence_align +fence_window +axi_fence_hold=30 +delay_min=0 +delay_max=2 +fence_case_min=10 \
  +t4_min_count=10 +max_instr=0

TOP_NEEDS_ftq_full := programs-interp
TOP_ARGS_ftq_full := +program=$(PROGRAMS_DIR)/interp/interp +ftq_fill=5 \
  +dec_ready_pct=100 +max_instr=$(TOP_INSTR)

# A redirect held for a commit while the bursts of its target line return, in
# code larger than the L1I
TOP_NEEDS_ftq_full_refill := programs-callgraph512
TOP_ARGS_ftq_full_refill := +program=$(PROGRAMS_DIR)/callgraph512/callgraph512 +ftq_fill=50 \
  +dec_ready_pct=100 +max_instr=$(TOP_INSTR)

TOP_NEEDS_dec_ready_low := programs-rvc
TOP_ARGS_dec_ready_low := +program=$(PROGRAMS_DIR)/rvc/rvc +dec_ready_pct=15 \
  +dec_stall_permille=30 +max_instr=$(TOP_INSTR)

TOP_NEEDS_l2_errors := programs-callgraph
TOP_ARGS_l2_errors := +program=$(PROGRAMS_DIR)/callgraph/callgraph \
  +axi_error_permille=30 +tlb_spurious_permille=5 +max_instr=$(TOP_INSTR)

TOP_ARGS_ubtb_loop := +synth=ubtb +dec_ready_pct=100 +dec_stall_permille=0 \
  +commit_pct=100 +taken_warmup=2000 +taken_window=2000 +taken_limit_milli=1000 \
  +max_instr=20000

TOP_ARGS_mbtb_loop := +synth=mbtb +dec_ready_pct=100 +dec_stall_permille=0 \
  +commit_pct=100 +taken_warmup=4000 +taken_window=2000 +taken_limit_milli=2000 \
  +max_instr=20000

# Two blocks per taken jump, the first cut after its second branch: no bubble
TOP_ARGS_cut_loop := +synth=cut +dec_ready_pct=100 +dec_stall_permille=0 \
  +commit_pct=100 +taken_warmup=2000 +taken_window=2000 +taken_limit_milli=2000 \
  +max_instr=40000

TOP_NEEDS_ittage_override := programs-interp
TOP_ARGS_ittage_override := +program=$(PROGRAMS_DIR)/interp/interp \
  +override_min_count=50 +max_instr=$(TOP_INSTR)

# CI stops after 6,000 instructions (about 170 overrides), and make top-full runs TOP_INSTR
TOP_ITTAGE_ITLB_INSTR ?= 6000
TOP_NEEDS_ittage_itlb := programs-ittage_itlb
TOP_ARGS_ittage_itlb := +program=$(PROGRAMS_DIR)/ittage_itlb/ittage_itlb \
  +override_min_count=50 +override_walk_min_count=50 +max_instr=$(TOP_ITTAGE_ITLB_INSTR)

# The first block after each backend and predecode redirect is overridden at P2 or P3,
# some after a fence.i (L1I miss) or an sfence.vma (ITLB miss). Those that end in their first
# line must not read the next one. CI stops after 10,000 of the trace's 16,142 instructions,
# and make top-full runs the whole trace.
TOP_OVERRIDE_FIRST_INSTR ?= 10000
TOP_NEEDS_override_first := programs-override_first
TOP_ARGS_override_first := +program=$(PROGRAMS_DIR)/override_first/override_first \
  +first_override_min=20 +first_line_check +max_instr=$(TOP_OVERRIDE_FIRST_INSTR)

# Indirect calls from one site to handlers near it and 8 MiB away, beyond the main BTB's
# reach. The handlers' history bits tell the targets apart, so once trained ITTAGE must
# predict at least 90% of the 2,000 far calls.
TOP_NEEDS_far_dispatch := programs-far_dispatch
TOP_ARGS_far_dispatch := +program=$(PROGRAMS_DIR)/far_dispatch/far_dispatch \
  +itt_far_min=1800 +max_instr=0

# Every return predicted taken must go to the right address. Returns not predicted taken
# are blocks of the init sweep and blocks not yet in the BTB, which the return stack never
# sees (see the unit note of the prediction pipeline).
TOP_NEEDS_ras_wrongpath := programs-ras_wrongpath
TOP_ARGS_ras_wrongpath := +program=$(PROGRAMS_DIR)/ras_wrongpath/ras_wrongpath \
  +ras_drop_min=1 +ret_stack_miss_max=0 +max_instr=$(TOP_INSTR)

# Prefetching removes most demand misses, so this test needs three times the
# usual run to see its 100 redirects to missing lines.
TOP_ARREADY_INSTR := $(if $(filter 0,$(TOP_INSTR)),0,$(shell expr 3 \* $(TOP_INSTR)))

TOP_ARGS_arready_high := +synth=bigloop +axi_arready_pct=100 +dec_ready_pct=100 \
  +dec_stall_permille=0 +t4_min_count=100 +max_instr=$(TOP_ARREADY_INSTR)

TOP_NEEDS_redirect_flushed_prefetch := programs-callgraph
TOP_ARGS_redirect_flushed_prefetch := +program=$(PROGRAMS_DIR)/callgraph/callgraph \
  +refetch_pct=5 +dec_ready_pct=100 +dec_stall_permille=0 +axi_align_beats +axi_align_prefetch \
  +max_instr=$(TOP_TRAFFIC_INSTR) +latency_min_count=20 +flushed_prefetch_min=20

# A lead held at 32 blocks and 200 more cycles of L2 latency for the bursts of prefetch
# MSHRs keep the prefetch cap full for about 40% of the run
TOP_NEEDS_t4_prefetch_busy := programs-callgraph512
TOP_ARGS_t4_prefetch_busy := +program=$(PROGRAMS_DIR)/callgraph512/callgraph512 \
  +lead=202020 +axi_prefetch_extra=200 +axi_arready_pct=100 +max_instr=40000 \
  +t4_full_min_count=20

# Backend redirects held until F2's demand lookup misses for a block that they drop, with the
# prefetch cap often full as in t4_prefetch_busy. Half of them are followed in the next cycle by
# a redirect on an older live instruction, for which the entry before a pending redirect's is
# often kept uncommitted. Each case of tb_f2_redirect_pkg must occur often enough.
TOP_NEEDS_redirect_f2_miss := programs-callgraph512
TOP_ARGS_redirect_f2_miss := +program=$(PROGRAMS_DIR)/callgraph512/callgraph512 \
  +lead=202020 +axi_prefetch_extra=200 +axi_arready_pct=100 +refetch_pct=5 \
  +f2_redirect=100 +f2_twice=50 +f2_case_min=20 +max_instr=20000

# Target 1 measured from predecode corrections of blocks that take two D2 cycles: every block
# of correct_long's second pass is cold and is corrected at its tenth instruction, and rvc
# has such blocks among its own. Decode is always ready, so that the corrections qualify.
TOP_NEEDS_correct_long := programs-correct_long
TOP_ARGS_correct_long := +program=$(PROGRAMS_DIR)/correct_long/correct_long \
  +dec_ready_pct=100 +dec_stall_permille=0 +pdr_latency_min=400 +pdr_long_min=240 +max_instr=0

TOP_NEEDS_rvc_correct_long := programs-rvc
TOP_ARGS_rvc_correct_long := +program=$(PROGRAMS_DIR)/rvc/rvc +dec_ready_pct=100 \
  +dec_stall_permille=0 +pdr_latency_min=200 +pdr_long_min=10 +max_instr=$(TOP_INSTR)

# Straight-line code with backend redirects held for an L1I valid-bit write and sent to a
# missing line of the written set, so that the write lands in cycle 1 (or 2) of the redirect.
# Variant F fills prefetches into the L1I back to back from a 150 to 250 cycle L2, and
# variant B moves buffer lines from a 60-cycle L2 with ARREADY high.
TOP_ARGS_t4_fill_set := +synth=straight +fill_set=5 +dec_ready_pct=100 +dec_stall_permille=0 \
  +axi_latency_min=150 +axi_latency_max=250 +fill_t4_min=200 +max_instr=20000
TOP_B_ARGS_t4_fill_set := +synth=straight +fill_set=5 +dec_ready_pct=100 +dec_stall_permille=0 \
  +axi_latency_min=60 +axi_latency_max=60 +axi_arready_pct=100 +fill_t4_min=200 \
  +max_instr=20000

# A loop in M mode whose block at 0x80000ff0 is predicted to exit at its jump, in the line
# before an executable page that is not cacheable, with exceptions to it from the loop. Target
# 1 counts them, and no AR may fetch the next page once the jump is predicted in both blocks
# that hold it (the redirect target and the loop's block at 0x80000fe0). The L1I model's
# mismatches do not stop the run, so that the summary shows the target-1 figures; they still
# fail it.
TOP_EXIT_ARGS := +except_target=80000ff0 +except_pct=10 +except_forbid=80001000 \
  +except_min=100 +dec_ready_pct=100 +dec_stall_permille=0 +latency_min_count=100 \
  +max_instr=6000 +verilator+error+limit+1000
TOP_ARGS_redirect_exit_first_line := +synth=exit_line $(TOP_EXIT_ARGS)

# The same in S mode under Sv39, with each exception preceded by sfence.vma of the next page,
# so that it is never in the ITLB and must not be walked
TOP_ARGS_redirect_exit_first_page := +synth=exit_line_sv39 +except_sfence=80001000 $(TOP_EXIT_ARGS)

# A loop in M mode whose block at 0x80000ffe, the last halfword of a line, exits at offset 0 at
# the end of a jal that starts in the block before, with exceptions to it from the loop. Read
# from there, the jal's upper half starts a 32-bit instruction that ends in the next line, which
# is not cacheable, so every such redirect needs that line although P1 gives the exit at offset 0.
TOP_ARGS_redirect_last_halfword := +synth=last_half +except_target=80000ffe +except_pct=10 \
  +except_offset0_min=50 +dec_ready_pct=100 +dec_stall_permille=0 +max_instr=6000

# A chain of 256 jumps, one per line and set, run 8 times with the reset lead. After its first
# use a line must hit until another line of its set or a fence.i, so every AR of the later passes
# is an error. The L1I model checks this in every variant B test, and here in variant F too.
TOP_NEEDS_move_chain := programs-move_chain
TOP_ARGS_move_chain := +program=$(PROGRAMS_DIR)/move_chain/move_chain +tlm_icache_refetch=1 \
  +max_instr=0

# Indirect jumps to 32 targets at random, each target crossing into a line that its evictors
# push out of the L1I, with an exit in its first line that the main BTB holds and the micro BTB
# does not. Decode is always ready, so that the redirects qualify.
TOP_NEEDS_p2_first_line := programs-p2_first_line
TOP_ARGS_p2_first_line := +program=$(PROGRAMS_DIR)/p2_first_line/p2_first_line \
  +dec_ready_pct=100 +dec_stall_permille=0 +first_line_override_min=150 +first_line_check \
  +max_instr=0

# The same with every target a c.j in the last halfword of its line. The errors do not stop the
# run, so that the summary shows the target-1 figures; they still fail it.
TOP_NEEDS_p2_last_halfword := programs-p2_last_halfword
TOP_ARGS_p2_last_halfword := \
  +program=$(PROGRAMS_DIR)/p2_last_halfword/p2_last_halfword +dec_ready_pct=100 \
  +dec_stall_permille=0 +first_line_override_min=150 +first_line_check +max_errors=1000 \
  +max_instr=0

# The loop of redirect_exit_first_line with a chain of 100 jumps before the block at
# 0x80000fe0, so that the micro BTB never holds the jump at 0x80000ff0 and P2 moves the exit of
# each exception's target into its first line in cycle 2
TOP_P2_EXIT_ARGS := +except_target=80000ff0 +except_pct=10 +except_forbid=80001000 \
  +except_min=100 +dec_ready_pct=100 +dec_stall_permille=0 +latency_min_count=100 \
  +first_line_override_min=50 +max_instr=30000 +verilator+error+limit+1000
TOP_ARGS_p2_uncached_line := +synth=exit_line_chain $(TOP_P2_EXIT_ARGS)

# The same in S mode under Sv39 with each exception preceded by sfence.vma of 0x80001000. The
# errors do not stop the run, so that the summary shows the target-1 figures; they still fail it.
TOP_ARGS_p2_first_page := +synth=exit_line_chain_sv39 +except_sfence=80001000 +max_errors=1000 \
  +first_line_check $(TOP_P2_EXIT_ARGS)

# A ring of 192 jal blocks, one of them at 0x80000ff0 with its jal at 0x80000ffc in the line
# before an executable page that is not cacheable. The main BTB ends that block in its first line
# at P2, after F0 has taken it with P1's 32 bytes, on every pass once trained. No pass may present
# an AR for 0x80001000 or wait for one, and 90 of the about 100 passes must be checked.
TOP_ARGS_p2_after_f0 := +synth=p2_after_f0 +pass_block=80000ff0 +pass_exit=80000ffc \
  +pass_forbid=80001000 +pass_min=90 +pass_gap_max=10 +dec_ready_pct=100 +dec_stall_permille=0 \
  +first_line_check +max_errors=1000 +max_instr=77000

# Exceptions from a loop to the 14 halfwords from 0x80000fe2, in a resident line whose next line
# is executable and not cacheable, with no branch up to 0x80001020 and ARREADY always high. Every
# such redirect with no burst of 0x80001000 outstanding must present ARVALID for that line by
# cycle 4 and deliver its first instruction by cycle 5.
TOP_ARGS_short_target_ar := +synth=short_target +except_target=80000fe2 +except_span=14 \
  +except_pct=10 +axi_arready_pct=100 +dec_ready_pct=100 +dec_stall_permille=0 \
  +second_ar_min=100 +first_line_check +max_errors=1000 +max_instr=8000

# The same for cacheable second lines: exceptions from the loop go in turn to the 32 line pairs
# of the code image, each to one of the 14 halfwords from offset 0x22 of the first line. The
# loop's chain, which runs after about one in 60 exceptions, keeps the first lines resident and
# evicts the second lines. The L1I model tells which lines are held, because the ports do not
# show an eviction.
TOP_ARGS_short_target_fill := +synth=short_pairs +except_target=80010022 +except_span=14 \
  +except_lines=32 +except_stride=80 +except_pct=40 +axi_arready_pct=100 +dec_ready_pct=100 \
  +dec_stall_permille=0 +second_ar_min=100 +first_line_check +max_errors=1000 +max_instr=14000

# LEAD written in two cycles in a row while prefetching, with initial leads 10 and then 20, and
# STATUS read five cycles after the second write. The L1I model's check of lines requested
# again is left to the other tests, so that this one checks the lead alone.
TOP_NEEDS_lead_pair := programs-callgraph
TOP_ARGS_lead_pair := +program=$(PROGRAMS_DIR)/callgraph/callgraph +lead_pair=2000 \
  +tlm_icache_refetch=0 +max_instr=4000

# 100 trap returns to 0x80001ff6, whose line is resident, with a 32-bit instruction at
# 0x80001ffe that reaches into a page the PMA makes not executable. Each target is handed over
# short and delivers its four compressed instructions and an access fault lane.
TOP_NEEDS_short_fault_lane := programs-short_fault_lane
TOP_ARGS_short_fault_lane := +program=$(PROGRAMS_DIR)/short_fault_lane/short_fault_lane \
  +dec_ready_pct=100 +dec_stall_permille=0 +short_fault_min=90 +max_instr=0

# RULES OF BOTH VARIANTS
# TOP_B_ARGS_<name> replaces the arguments of a test in variant B
define top_test_rule
test-top_$(1): $$(TOP_SIM) $$(TOP_NEEDS_$(1))
	$$(call run_top,top_$(1),$$(TOP_ARGS_$(1)),$$(TOP_SIM),$$(TOP_LOGS))

test-top_b_$(1): $$(TOP_B_SIM) $$(TOP_NEEDS_$(1))
	$$(call run_top,top_b_$(1),$$(or $$(TOP_B_ARGS_$(1)),$$(TOP_ARGS_$(1))),$$(TOP_B_SIM),$$(TOP_B_LOGS))
endef
$(foreach test,$(TOP_TESTS),$(eval $(call top_test_rule,$(test))))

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

# HINT READY LOW
# The same run with hint ready always high and with long stretches of ready low must give
# the same decode and AR signature, because nothing in prediction or fetch waits on hints.
# CI stops both runs after 10,000 instructions (about 150 hints with ready low in variant B),
# and make top-full runs TOP_INSTR.
TOP_HINT_INSTR ?= 10000
TOP_HINT_ARGS = +program=$(PROGRAMS_DIR)/callgraph/callgraph +ctrl=3 +max_instr=$(TOP_HINT_INSTR)
TOP_HINT_LOW_ARGS = +hint_ready_pct=50 +hint_low_permille=5 +hint_low_min=500 +hint_low_max=3000

# hint_rule(test name, simulator, log folder, arguments of the low run)
define hint_rule
	$(call run_top,$(1)_high,$(TOP_HINT_ARGS) +hint_ready_pct=100,$(2),$(3))
	$(call run_top,$(1),$(TOP_HINT_ARGS) $(TOP_HINT_LOW_ARGS) $(4),$(2),$(3))
	@high=$$(sed -n 's/^  signature //p' $(call TOP_LOG,$(1)_high,,,$(3))); \
	  low=$$(sed -n 's/^  signature //p' $(call TOP_LOG,$(1),,,$(3))); \
	  if [ -z "$$high" ] || [ "$$high" != "$$low" ]; then \
	    echo "FAIL $(1): signature $$low with hint ready low, $$high with it high"; \
	    exit 1; fi; \
	  echo "PASS $(1): signature $$low in both runs"
endef

test-top_hint_ready_low: $(TOP_SIM) programs-callgraph
	$(call hint_rule,top_hint_ready_low,$(TOP_SIM),$(TOP_LOGS),)

test-top_b_hint_ready_low: $(TOP_B_SIM) programs-callgraph
	$(call hint_rule,top_b_hint_ready_low,$(TOP_B_SIM),$(TOP_B_LOGS),+hint_min_count=50 +hint_hold_min=500)

# TARGET 3
# callgraph512_long (four passes over its 512 functions) with a fixed 24-cycle L2, run with
# prefetch off and then on through CTRL; the second run compares its counters with the first.
# In CI both runs stop after TARGET3_INSTR instructions (two passes), and make target3
# runs the whole trace.
TARGET3_INSTR ?= 100000
TARGET3_ARGS = +program=$(PROGRAMS_DIR)/callgraph512_long/callgraph512_long +max_instr=$(TARGET3_INSTR) \
  +axi_latency_min=24 +axi_latency_max=24 +axi_arready_pct=100 +axi_rvalid_pct=100 \
  +dec_ready_pct=100 +dec_stall_permille=0 +max_cycles=20000000 +max_errors=1000

# target3_rule(test name, simulator, log folder). A run with prefetch off that fails another
# check still gives its baseline, so the run with prefetch on goes ahead and measures target 3,
# and the test fails at the end.
define target3_rule
	@mkdir -p $(3)
	@echo "$(2) +seed=$(TOP_SEED) +test=$(1)_off $(TARGET3_ARGS) +ctrl=0 +target3_off"
	@$(2) +seed=$(TOP_SEED) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 +test=$(1)_off \
	  $(TARGET3_ARGS) +ctrl=0 +target3_off $(TOP_ARGS) > $(call TOP_LOG,$(1)_off,,,$(3)) 2>&1; \
	  off_status=$$?; grep -v '^@' $(call TOP_LOG,$(1)_off,,,$(3)) | tail -40; \
	  off_failed=$$(grep -c '^FAIL' $(call TOP_LOG,$(1)_off,,,$(3))); \
	  if [ $$off_status -ne 0 ] && [ $$off_failed -eq 0 ]; then \
	    echo "FAIL $(1)_off: simulator exited with status $$off_status"; off_failed=1; fi; \
	  baseline=$$(sed -n 's/^target 3 baseline: MISS_STALL \([0-9]*\).*/\1/p' \
	  $(call TOP_LOG,$(1)_off,,,$(3))); \
	  if [ -z "$$baseline" ]; then \
	    echo "FAIL $(1): no baseline in $(call TOP_LOG,$(1)_off,,,$(3))"; exit 1; fi; \
	  echo "$(2) +seed=$(TOP_SEED) +test=$(1) $(TARGET3_ARGS) +ctrl=1 +target3_baseline=$$baseline"; \
	  $(2) +seed=$(TOP_SEED) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 +test=$(1) \
	    $(TARGET3_ARGS) +ctrl=1 +target3_baseline=$$baseline $(TOP_ARGS) \
	    > $(call TOP_LOG,$(1),,,$(3)) 2>&1; status=$$?; \
	  grep '^target 3\|^PASS\|^FAIL\|^ERROR' $(call TOP_LOG,$(1),,,$(3)); \
	  if [ $$status -ne 0 ] && ! grep -q '^FAIL' $(call TOP_LOG,$(1),,,$(3)); then \
	    echo "FAIL $(1): simulator exited with status $$status"; fi; \
	  if [ $$off_failed -ne 0 ]; then \
	    echo "FAIL $(1): the run with prefetch off failed, see $(call TOP_LOG,$(1)_off,,,$(3))"; exit 1; fi; \
	  exit $$status
endef

test-top_target3: $(TOP_SIM) programs-callgraph512_long
	$(call target3_rule,top_target3,$(TOP_SIM),$(TOP_LOGS))

test-top_b_target3: $(TOP_B_SIM) programs-callgraph512_long
	$(call target3_rule,top_b_target3,$(TOP_B_SIM),$(TOP_B_LOGS))

target3:
	$(MAKE) --no-print-directory -k test-top_target3 test-top_b_target3 TARGET3_INSTR=0

# FULL RUNS
# The tests that CI runs shorter, at their full length
TOP_SHORTENED := override_first ittage_itlb redirect_latency_traffic redirect_flushed_prefetch \
  hint_ready_low

top-full:
	$(MAKE) --no-print-directory -k $(foreach test,$(TOP_SHORTENED),test-top_$(test) test-top_b_$(test)) \
	  TOP_OVERRIDE_FIRST_INSTR=0 TOP_ITTAGE_ITLB_INSTR=$(TOP_INSTR) TOP_TRAFFIC_INSTR=$(TOP_INSTR) \
	  TOP_HINT_INSTR=$(TOP_INSTR)

# SEED SWEEP
# Every top-level test of both variants at each seed of TOP_SEEDS, at its CI length and
# outside CI. A check is named after its test and seed (top_b_l2_errors.s3), and each
# seed keeps its logs in a folder of its own.
TOP_SEEDS ?= 1 2 3 4
TOP_SEED_JOBS ?= 3
TOP_SEED_DIR = $(BUILD_DIR)/top_seeds
TOP_NEEDS_hint_ready_low := programs-callgraph
TOP_NEEDS_target3 := programs-callgraph512_long
TOP_SEED_CHECKS := $(foreach seed,$(TOP_SEEDS),$(foreach test,$(TOP_TESTS) $(TOP_PAIRED), \
  top_$(test).s$(seed) top_b_$(test).s$(seed)))
TOP_SEED_FIRST := $(foreach seed,$(TOP_SEEDS),$(foreach test,target3 t4_prefetch_busy, \
  top_$(test).s$(seed) top_b_$(test).s$(seed)))

define top_seed_rule
seed-top_$(1).s$(2): $$(TOP_SIM) $$(TOP_NEEDS_$(1))
	@$$(MAKE) --no-print-directory test-top_$(1) TOP_SEED=$(2) TOP_LOGS=$$(TOP_SEED_DIR)/s$(2)/top

seed-top_b_$(1).s$(2): $$(TOP_B_SIM) $$(TOP_NEEDS_$(1))
	@$$(MAKE) --no-print-directory test-top_b_$(1) TOP_SEED=$(2) \
	  TOP_B_LOGS=$$(TOP_SEED_DIR)/s$(2)/top_b
endef
$(foreach seed,$(TOP_SEEDS),$(foreach test,$(TOP_TESTS) $(TOP_PAIRED), \
  $(eval $(call top_seed_rule,$(test),$(seed)))))

.PHONY: top-seeds
top-seeds:
	$(PYTHON) dv/scripts/run_tests.py --kind seed --make "$(MAKE)" --jobs $(TOP_SEED_JOBS) \
	  --first "$(TOP_SEED_FIRST)" $(TOP_SEED_CHECKS)
