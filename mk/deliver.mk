# Predecode, aligner, instruction buffer and decode port

DELIVER_BUILD := $(BUILD_DIR)/deliver
DELIVER_RTL := $(shell cat rtl/deliver/deliver.f 2>/dev/null)
DELIVER_TB := dv/unit/deliver
DELIVER_VFLAGS := --binary --timing --assert -Wno-fatal -Irtl/include --x-assign unique --x-initial unique \
  -j $(JOBS) --build-jobs $(JOBS)
DELIVER_RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(DELIVER_SEED)
DELIVER_SEED ?= 1
DELIVER_BLOCKS ?= 20000
DELIVER_FLOW_BIN := $(DELIVER_BUILD)/flow/Vtb_deliver
DELIVER_FLOW_SRC := $(DELIVER_TB)/deliver_ref_pkg.sv $(DELIVER_TB)/deliver_model_pkg.sv $(DELIVER_RTL) \
  $(shell cat dv/checkers/deliver.f 2>/dev/null) $(DELIVER_TB)/tb_deliver.sv

DELIVER_SKID_BLOCKS ?= 20000
# Cases inside delivery that the ports do not show, by the cover properties of its checkers
DELIVER_SKID_COVERS ?= c_skid_full_at_correction c_skid_full_at_flush_all c_skid_full_at_override_flush \
  c_skid_drain c_correct_first_of_two

TESTS += deliver_predecode deliver_flow deliver_latency deliver_skid

.PHONY: test-deliver_predecode test-deliver_flow test-deliver_latency test-deliver_skid

test-deliver_predecode:
	@mkdir -p $(DELIVER_BUILD)
	$(VERILATOR) $(DELIVER_VFLAGS) --top-module tb_predecode -Mdir $(DELIVER_BUILD)/predecode \
	  $(DELIVER_TB)/deliver_ref_pkg.sv rtl/deliver/dmi_rvc_expand.v rtl/deliver/dmi_predecode.v \
	  $(DELIVER_TB)/tb_predecode.sv
	$(DELIVER_BUILD)/predecode/Vtb_predecode

# The build counts cover properties for deliver_skid. Outside make test, where the coverage
# build names a data file per run, each test writes its data to a file of its own.
DELIVER_COVERAGE_FILE = $(if $(DMI_COVERAGE_DIR),,+verilator+coverage+file+$(DELIVER_BUILD)/$(1).dat)

$(DELIVER_FLOW_BIN): $(DELIVER_FLOW_SRC) rtl/include/dmi_defs.vh mk/deliver.mk
	@mkdir -p $(DELIVER_BUILD)
	$(VERILATOR) $(DELIVER_VFLAGS) --coverage-user --top-module tb_deliver -Mdir $(DELIVER_BUILD)/flow \
	  $(DELIVER_TB)/deliver_ref_pkg.sv $(DELIVER_TB)/deliver_model_pkg.sv $(DELIVER_RTL) \
	  -f dv/checkers/deliver.f $(DELIVER_TB)/tb_deliver.sv

test-deliver_flow: $(DELIVER_FLOW_BIN)
	$(DELIVER_FLOW_BIN) +seed=$(DELIVER_SEED) +blocks=$(DELIVER_BLOCKS) $(DELIVER_RANDOM_INIT) \
	  $(call DELIVER_COVERAGE_FILE,flow)

test-deliver_latency: $(DELIVER_FLOW_BIN)
	$(DELIVER_FLOW_BIN) +latency $(DELIVER_RANDOM_INIT) $(call DELIVER_COVERAGE_FILE,latency)

# Stalls in D2 with packets behind them, and every flush kind around them. The run fails unless
# each of DELIVER_SKID_COVERS was hit.
test-deliver_skid: $(DELIVER_FLOW_BIN)
	rm -f $(DELIVER_BUILD)/skid.dat
	$(DELIVER_FLOW_BIN) +skid +seed=$(DELIVER_SEED) +blocks=$(DELIVER_SKID_BLOCKS) \
	  $(DELIVER_RANDOM_INIT) $(call DELIVER_COVERAGE_FILE,skid)
	data=$${DMI_COVERAGE_DIR:+$$(ls -t $$DMI_COVERAGE_DIR/*.dat 2>/dev/null | head -1)}; \
	  $(PYTHON) dv/scripts/cover_hits.py --test deliver_skid \
	  --data $${data:-$(DELIVER_BUILD)/skid.dat} $(DELIVER_SKID_COVERS)

# Buffer order and occupancy, bounded proof of 9 cycles from reset (abc bmc3),
# with a cover of a full buffer
FORMAL += deliver_ibuf

.PHONY: formal-deliver_ibuf

formal-deliver_ibuf:
	@mkdir -p $(DELIVER_BUILD)/formal
	rm -rf $(DELIVER_BUILD)/formal/deliver_ibuf_bmc $(DELIVER_BUILD)/formal/deliver_ibuf_cover
	cd dv/formal/deliver_ibuf && \
	  sby -f -d $(abspath $(DELIVER_BUILD))/formal/deliver_ibuf_bmc deliver_ibuf.sby bmc && \
	  sby -f -d $(abspath $(DELIVER_BUILD))/formal/deliver_ibuf_cover deliver_ibuf.sby cover \
	  && echo "PASS formal-deliver_ibuf" || { echo "FAIL formal-deliver_ibuf"; exit 1; }
