PROGRAMS_DIR := $(BUILD_DIR)/programs
PROGRAMS_CASES := dv/tests/cases
PROGRAMS_SCRIPTS := dv/programs

PROGRAMS := callgraph callgraph512 callgraph512_long interp recursion rvc vm_sv39 vm_sv48 pagecross \
  pmpfault ittage_itlb ras_wrongpath override_first \
  far_dispatch fence_window correct_long move_chain p2_first_line p2_last_halfword short_fault_lane

# Programs that leave M mode need the CPU state and PMP events in the log
PROGRAMS_CPU_LOG := vm_sv39 vm_sv48 pagecross pmpfault ittage_itlb override_first

RISCV_PREFIX ?= riscv64-unknown-elf-
QEMU_RISCV ?= qemu-system-riscv64
QEMU_TIMEOUT ?= 600

CALLGRAPH_SEED := 11
CALLGRAPH_CALLS := 300
CALLGRAPH512_SEED := 512
CALLGRAPH512_CALLS ?= 1024
# target 3: four passes over the 512 functions of callgraph512
CALLGRAPH512_LONG_CALLS := 2048

# Tools are looked up only when a recipe runs, so other targets work without them
program_tool = $(or $(shell command -v $(1) 2>/dev/null),$(error $(1) is not installed))
RISCV_CC = $(call program_tool,$(RISCV_PREFIX)gcc)
RISCV_OBJDUMP = $(call program_tool,$(RISCV_PREFIX)objdump)
QEMU_RISCV_TOOL = $(call program_tool,$(QEMU_RISCV))

RISCV_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -ffreestanding -fno-builtin \
  -fno-pic -fno-asynchronous-unwind-tables -nostdlib -nostartfiles -static \
  -I$(PROGRAMS_CASES) -Wa,-march=rv64gc
RISCV_LDFLAGS := -T $(PROGRAMS_CASES)/link.ld -Wl,--build-id=none -Wl,--no-warn-rwx-segments

QEMU_FLAGS := -M virt -m 128M -smp 1 -bios none -nographic -monitor none -serial none \
  -accel tcg,one-insn-per-tb=on
QEMU_LOG := in_asm,exec,nochain,int
QEMU_LOG_CPU := $(QEMU_LOG),cpu,trace:pmpcfg_csr_write,trace:pmpaddr_csr_write

PROGRAMS_COMMON := $(PROGRAMS_CASES)/crt.S $(PROGRAMS_CASES)/test_macros.h $(PROGRAMS_CASES)/link.ld

# GENERATED SOURCES
$(PROGRAMS_DIR)/callgraph/callgraph.S: $(PROGRAMS_SCRIPTS)/gen_callgraph.py
	@mkdir -p $(@D)
	$(PYTHON) $< --seed $(CALLGRAPH_SEED) --functions 180 --function-bytes 1024 \
	  --cold-bytes 80 --calls $(CALLGRAPH_CALLS) --dispatch direct --out $@

$(PROGRAMS_DIR)/callgraph512/params: FORCE
	@mkdir -p $(@D)
	@echo "$(CALLGRAPH512_SEED) $(CALLGRAPH512_CALLS)" | cmp -s - $@ || \
	  echo "$(CALLGRAPH512_SEED) $(CALLGRAPH512_CALLS)" > $@

$(PROGRAMS_DIR)/callgraph512/callgraph512.S: $(PROGRAMS_SCRIPTS)/gen_callgraph.py \
    $(PROGRAMS_DIR)/callgraph512/params
	$(PYTHON) $< --seed $(CALLGRAPH512_SEED) --functions 512 --function-bytes 1024 \
	  --cold-bytes 128 --calls $(CALLGRAPH512_CALLS) --dispatch table --out $@

$(PROGRAMS_DIR)/callgraph512_long/callgraph512_long.S: $(PROGRAMS_SCRIPTS)/gen_callgraph.py
	@mkdir -p $(@D)
	$(PYTHON) $< --seed $(CALLGRAPH512_SEED) --functions 512 --function-bytes 1024 \
	  --cold-bytes 128 --calls $(CALLGRAPH512_LONG_CALLS) --dispatch table --out $@

PROGRAM_SOURCES_callgraph := $(PROGRAMS_DIR)/callgraph/callgraph.S
PROGRAM_SOURCES_callgraph512 := $(PROGRAMS_DIR)/callgraph512/callgraph512.S
PROGRAM_SOURCES_callgraph512_long := $(PROGRAMS_DIR)/callgraph512_long/callgraph512_long.S
PROGRAM_SOURCES_interp := $(PROGRAMS_CASES)/interp.c
PROGRAM_SOURCES_recursion := $(PROGRAMS_CASES)/recursion.S
PROGRAM_SOURCES_rvc := $(PROGRAMS_CASES)/rvc.S $(PROGRAMS_CASES)/rvc_compiled.c
PROGRAM_SOURCES_vm_sv39 := $(PROGRAMS_CASES)/vm_sv39.S
PROGRAM_SOURCES_vm_sv48 := $(PROGRAMS_CASES)/vm_sv48.S
PROGRAM_SOURCES_pagecross := $(PROGRAMS_CASES)/pagecross.S
PROGRAM_SOURCES_pmpfault := $(PROGRAMS_CASES)/pmpfault.S
PROGRAM_SOURCES_ittage_itlb := $(PROGRAMS_CASES)/ittage_itlb.S
PROGRAM_SOURCES_ras_wrongpath := $(PROGRAMS_CASES)/ras_wrongpath.S
PROGRAM_SOURCES_override_first := $(PROGRAMS_CASES)/override_first.S
PROGRAM_SOURCES_far_dispatch := $(PROGRAMS_CASES)/far_dispatch.S
PROGRAM_SOURCES_fence_window := $(PROGRAMS_CASES)/fence_window.S
PROGRAM_SOURCES_correct_long := $(PROGRAMS_CASES)/correct_long.S
PROGRAM_SOURCES_move_chain := $(PROGRAMS_CASES)/move_chain.S
PROGRAM_SOURCES_p2_first_line := $(PROGRAMS_CASES)/p2_first_line.S
PROGRAM_SOURCES_p2_last_halfword := $(PROGRAMS_CASES)/p2_last_halfword.S
PROGRAM_SOURCES_short_fault_lane := $(PROGRAMS_CASES)/short_fault_lane.S

# pmpfault runs one page from an executable region that is not cacheable
PROGRAM_PMA_pmpfault := --pma 80000000:196000:1:1 --pma 80196000:1000:1:0 \
  --pma 80197000:7e69000:1:1

# short_fault_lane runs up to a page that is executable in neither the PMA nor its PMP stand-in
PROGRAM_PMA_short_fault_lane := --pma 80000000:2000:1:1 --pma 80002000:1000:0:1 \
  --pma 80003000:7ffd000:1:1

PROGRAM_DEPS_vm_sv39 := $(PROGRAMS_CASES)/vm_common.S
PROGRAM_DEPS_vm_sv48 := $(PROGRAMS_CASES)/vm_common.S
PROGRAM_DEPS_p2_last_halfword := $(PROGRAMS_CASES)/p2_first_line.S

# PER-PROGRAM RULES
define program_rules
$(PROGRAMS_DIR)/$(1)/$(1).elf: $(PROGRAM_SOURCES_$(1)) $(PROGRAM_DEPS_$(1)) $(PROGRAMS_COMMON)
	@mkdir -p $$(@D)
	$$(RISCV_CC) $$(RISCV_CFLAGS) -o $$@ $(PROGRAMS_CASES)/crt.S $(PROGRAM_SOURCES_$(1)) $$(RISCV_LDFLAGS)

$(PROGRAMS_DIR)/$(1)/$(1).hex: $(PROGRAMS_DIR)/$(1)/$(1).elf $(PROGRAMS_SCRIPTS)/elf_image.py
	$$(PYTHON) $(PROGRAMS_SCRIPTS)/elf_image.py $$< $$@ || { rm -f $$@; exit 1; }

$(PROGRAMS_DIR)/$(1)/$(1).dis: $(PROGRAMS_DIR)/$(1)/$(1).elf
	$$(RISCV_OBJDUMP) -d $$< > $$@ || { rm -f $$@; exit 1; }

$(PROGRAMS_DIR)/$(1)/$(1).trace: $(PROGRAMS_DIR)/$(1)/$(1).elf $(PROGRAMS_SCRIPTS)/qemu_trace.py \
    $(PROGRAMS_SCRIPTS)/elf_image.py
	rm -f $$@ $$(@:.trace=.cfg)
	timeout $(QEMU_TIMEOUT) $$(QEMU_RISCV_TOOL) $(QEMU_FLAGS) -kernel $$< \
	  -d $(if $(filter $(1),$(PROGRAMS_CPU_LOG)),$(QEMU_LOG_CPU),$(QEMU_LOG)) \
	  -D $$(@:.trace=.log) || { echo "$(1): QEMU exited with status $$$$?"; exit 1; }
	$$(PYTHON) $(PROGRAMS_SCRIPTS)/qemu_trace.py --log $$(@:.trace=.log) --elf $$< \
	  --trace $$@.tmp --cfg $$(@:.trace=.cfg) $(PROGRAM_PMA_$(1)) && mv $$@.tmp $$@

programs-$(1): $(addprefix $(PROGRAMS_DIR)/$(1)/$(1).,elf hex dis trace)
endef

$(foreach program,$(PROGRAMS),$(eval $(call program_rules,$(program))))

.PHONY: programs test-programs FORCE $(addprefix programs-,$(PROGRAMS))
FORCE:

programs: $(addprefix programs-,$(PROGRAMS))

TESTS += programs

# A failed build leaves older outputs behind, so it fails the test on its own
test-programs:
	@status=0; \
	$(MAKE) --no-print-directory -k programs || { echo "FAIL programs: build failed"; status=1; }; \
	$(PYTHON) $(PROGRAMS_SCRIPTS)/check_trace.py --dir $(PROGRAMS_DIR) $(PROGRAMS) || status=1; \
	exit $$status
