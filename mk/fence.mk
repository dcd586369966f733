# Fence and monitor unit tests

FENCE_BUILD := $(BUILD_DIR)/fence
FENCE_VFLAGS := --binary --timing --assert --unroll-count 4 -j $(JOBS) --build-jobs $(JOBS) \
  -Irtl/include
FENCE_CYCLES ?= 20000
CC ?= gcc

TESTS += fence_regs fence_regs_b

.PHONY: test-fence_regs test-fence_regs_b

$(FENCE_BUILD)/regs.txt: sw/dmi_ifu_regs.h dv/unit/fence/print_regs.c
	@mkdir -p $(FENCE_BUILD)
	$(CC) -O2 -Wall -Wextra -Werror -Isw -o $(FENCE_BUILD)/print_regs dv/unit/fence/print_regs.c
	$(FENCE_BUILD)/print_regs > $@

test-fence_regs test-fence_regs_b: test-fence_%: $(FENCE_BUILD)/regs.txt
	$(VERILATOR) $(FENCE_VFLAGS) --top-module tb_fence_mon -Mdir $(FENCE_BUILD)/$* \
	  -GVARIANT=$(if $(filter regs_b,$*),1,0) \
	  dv/unit/fence/tb_fence_mon.sv -f rtl/fence/fence.f -f dv/checkers/fence.f
	$(FENCE_BUILD)/$*/Vtb_fence_mon +header=$(FENCE_BUILD)/regs.txt +cycles=$(FENCE_CYCLES)
