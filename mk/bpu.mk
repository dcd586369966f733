# Prediction pipeline unit tests

BPU_BUILD := $(BUILD_DIR)/bpu
BPU_MODEL := $(shell sed -n 's|^\(dv/.*\)|\1|p' dv/tlm/bpu.f)
BPU_TB_SRCS := dv/unit/bpu/tb_bpu.sv
BPU_CHECKERS := $(shell cat dv/checkers/bpu.f 2>/dev/null)
BPU_RTL := $(shell cat rtl/common/common.f rtl/bpu/bpu.f)
BPU_SEED ?= 1
BPU_RANDOM_CYCLES ?= 30000
BPU_VFLAGS := --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) -Irtl/include \
  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --top-module tb_bpu

BPU_TESTS := random loop bubble ras far
TESTS += $(addprefix bpu_,$(BPU_TESTS))

$(BPU_BUILD)/Vtb_bpu: $(BPU_RTL) $(BPU_CHECKERS) $(BPU_MODEL) $(BPU_TB_SRCS) dv/checkers/bpu.f dv/tlm/bpu.f
	@mkdir -p $(@D)
	$(VERILATOR) $(BPU_VFLAGS) $(SIM_FAST) --Mdir $(@D) -o Vtb_bpu $(BPU_RTL) $(BPU_CHECKERS) -f dv/tlm/bpu.f $(BPU_TB_SRCS) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; echo "FAIL bpu build"; exit 1; }

.PHONY: $(addprefix test-bpu_,$(BPU_TESTS))
test-bpu_random: $(BPU_BUILD)/Vtb_bpu
	$< +test=random +seed=$(BPU_SEED) +cycles=$(BPU_RANDOM_CYCLES)

test-bpu_loop: $(BPU_BUILD)/Vtb_bpu
	$< +test=loop +cycles=3000

test-bpu_bubble: $(BPU_BUILD)/Vtb_bpu
	$< +test=bubble +cycles=4000

test-bpu_ras: $(BPU_BUILD)/Vtb_bpu
	$< +test=ras +seed=$(BPU_SEED) +cycles=8000

test-bpu_far: $(BPU_BUILD)/Vtb_bpu
	$< +test=far +seed=$(BPU_SEED) +cycles=40000

# Training queue bounds, k-induction at an 8-entry FTQ
FORMAL += bpu_queue

.PHONY: formal-bpu_queue
formal-bpu_queue:
	@mkdir -p $(BPU_BUILD)
	cd dv/formal/bpu_queue && sby -f -d $(abspath $(BPU_BUILD))/formal_queue bpu_queue.sby \
	  > $(abspath $(BPU_BUILD))/formal_queue.log 2>&1; \
	if grep -q "DONE (PASS" $(abspath $(BPU_BUILD))/formal_queue.log; then \
	  echo "PASS formal bpu_queue"; \
	else tail -n 20 $(abspath $(BPU_BUILD))/formal_queue.log; echo "FAIL formal bpu_queue"; exit 1; fi
