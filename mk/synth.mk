# Synthesis and layout through the OpenROAD flow (outside CI)

SYNTH_CORES ?= 2

# SYNTH_VARIANT 0 is variant F, 1 is variant B
SYNTH_VARIANT ?= 0
SYNTH_WORK = $(abspath $(BUILD_DIR)/syn$(if $(filter 1,$(SYNTH_VARIANT)),_b))
SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7/dmi_ifu/base
SYNTH_REPORTS = $(SYNTH_WORK)/reports/asap7/dmi_ifu/base
ORFS_MAKE = nice $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) DMI_ROOT=$(CURDIR) \
  WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES) DMI_VARIANT=$(SYNTH_VARIANT)

.PHONY: synth synth-timing pnr check-flow

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FAIL synth: no flow in FLOW_HOME"; exit 1; }

# The flow does not see changes to headers or to the configuration, so
# every run starts synthesis afresh.
synth: check-flow
	$(ORFS_MAKE) clean_synth
	$(ORFS_MAKE) synth || { echo "FAIL synth: synthesis stopped"; exit 1; }
	$(MAKE) --no-print-directory synth-timing

synth-timing: check-flow
	@rm -f $(SYNTH_REPORTS)/synth_summary.dat
	$(ORFS_MAKE) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=1_4_timing \
	  > /dev/null || { echo "FAIL synth: timing stopped"; exit 1; }
	@set -o pipefail; $(PYTHON) syn/summary.py $(SYNTH_REPORTS)/synth_summary.dat \
	  $(SYNTH_RESULTS)/mem.json | tee $(SYNTH_REPORTS)/synth_summary.txt

# UNIT LAYOUT
# Each unit is laid out as its own top level. Units past about 40,000 cells
# run with reduced parameters, so that each routes in about an hour. The L1I
# runs as variant B, where the prefetched marks are unused, so its event
# block with the marks is laid out alone as variant F. The delivery unit and
# the prediction unit stay far above 40,000 cells at every reduced size, so
# they are laid out stage by stage, each stage module as its own top level.
# D2 is past 40,000 cells alone, so it runs as its two halves.
PNR_DELIVER_STAGES = dmi_d1 dmi_d2_exit dmi_d2_lanes dmi_ibuf
# P1, P3 and the recovery stage hold the micro BTB, ITTAGE and the return
# stack, which also run alone.
PNR_BPU_STAGES = dmi_ubtb dmi_bpu_hist dmi_bpu_tage dmi_ittage dmi_ras dmi_bpu_train \
  dmi_bpu_p1 dmi_bpu_p3 dmi_bpu_recover
PNR_UNITS = dmi_fence_mon dmi_prefetch dmi_itlb dmi_ftq dmi_ic_events dmi_icache \
  $(PNR_DELIVER_STAGES) $(PNR_BPU_STAGES)
PNR_DESIGN ?= $(PNR_UNITS)
PNR_CORES ?= 2
# PNR_CLEAN= continues a unit's flow from the results already in its folder
PNR_CLEAN ?= clean_all
PNR_WORK = $(abspath $(BUILD_DIR)/pnr)

PNR_PARAMS_dmi_fence_mon = VARIANT 0
PNR_PARAMS_dmi_prefetch = VARIANT 1
PNR_PARAMS_dmi_itlb = ITLB_ENTRIES 16
PNR_PARAMS_dmi_ftq = FTQ_ENTRIES 16 FTQ_IDX_W 4
PNR_PARAMS_dmi_ic_events = VARIANT 0
PNR_PARAMS_dmi_icache = VARIANT 1 MSHR_COUNT 4 PF_MSHR_CAP 3 PB_LINES 4
PNR_PARAMS_dmi_deliver = FTQ_ENTRIES 16 FTQ_IDX_W 4 IBUF_DEPTH 16
PNR_PARAMS_dmi_bpu = FTQ_ENTRIES 16 FTQ_IDX_W 4 UBTB_ENTRIES 16

# Flow settings of one unit. The event block's first run left 810 router
# violations at 40 percent utilization, so it is given more room. ITTAGE's
# clock tree reaches its macros about 185 ps after its registers at BC, so
# every macro input from a port needs hold buffers at the macro's pins, and
# its first run on the clock tree reference found no legal site for 14 of
# them. Its macros are spaced 5 um apart with a 1 um blockage, so that the
# channels between them take the buffers.
PNR_FLOW_dmi_ic_events = CORE_UTILIZATION=30
PNR_FLOW_dmi_ittage = MACRO_PLACE_HALO="5 5" MACRO_BLOCKAGE_HALO=1

PNR_MAKE = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) DMI_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES) \
  WORK_HOME=$(PNR_WORK)/$* DMI_DESIGN=$* DMI_TOP_PARAMS="$(PNR_PARAMS_$*)" $(PNR_FLOW_$*)

.PHONY: $(addprefix pnr-,$(PNR_UNITS) dmi_deliver dmi_bpu) pnr-summary
.PHONY: $(addprefix pnr-synth-,$(PNR_UNITS) dmi_deliver dmi_bpu) $(addprefix pnr-synth-timing-,$(PNR_UNITS) dmi_deliver dmi_bpu) \
  $(addprefix pnr-endpoints-,$(PNR_UNITS) dmi_deliver dmi_bpu)

# A unit whose flow stops still goes to the summary, which fails it there
$(addprefix pnr-,$(PNR_UNITS) dmi_deliver dmi_bpu): pnr-%: check-flow
	$(if $(PNR_CLEAN),$(PNR_MAKE) $(PNR_CLEAN))
	$(PNR_MAKE) finish || echo "FAIL pnr $*: flow stopped"
	$(PNR_MAKE) run RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=6_9_pnr_summary \
	  > /dev/null || echo "FAIL pnr $*: report stopped"

# The flow's synthesis step alone gives a unit's cell count
$(addprefix pnr-synth-,$(PNR_UNITS) dmi_deliver dmi_bpu): pnr-synth-%: check-flow
	$(PNR_MAKE) clean_synth
	$(PNR_MAKE) synth || { echo "FAIL pnr-synth $*: synthesis stopped"; exit 1; }
	@grep -m1 ' cells$$' $(PNR_WORK)/$*/reports/asap7/$*/base/synth_stat.txt

# WC setup of that netlist before placement, against the SDC as it is now
$(addprefix pnr-synth-timing-,$(PNR_UNITS) dmi_deliver dmi_bpu): pnr-synth-timing-%: check-flow
	@test -f $(PNR_WORK)/$*/results/asap7/$*/base/1_synth.odb || \
	  { echo "FAIL pnr-synth-timing $*: no netlist, make pnr-synth-$* writes it"; exit 1; }
	@mkdir -p $(PNR_WORK)/$*/reports/asap7/$*/base
	@set -o pipefail; $(PNR_MAKE) run RUN_SCRIPT=$(abspath syn/stage_timing.tcl) \
	  RUN_LOG_NAME_STEM=1_9_stage_timing > $(PNR_WORK)/$*/reports/asap7/$*/base/stage_timing.txt 2>&1 \
	  || { tail -5 $(PNR_WORK)/$*/reports/asap7/$*/base/stage_timing.txt; echo "FAIL pnr-synth-timing $*: sta stopped"; exit 1; }
	@grep -q '^failing endpoints' $(PNR_WORK)/$*/reports/asap7/$*/base/stage_timing.txt \
	  || { echo "FAIL pnr-synth-timing $*: no endpoint count"; exit 1; }
	@grep -E '^worst slack|^failing endpoints' $(PNR_WORK)/$*/reports/asap7/$*/base/stage_timing.txt
	@echo "$*: $(PNR_WORK)/$*/reports/asap7/$*/base/stage_timing.txt"

# Worst setup paths into named register groups of a unit after pnr-synth
PNR_ENDPOINTS ?= park_seen_free_reg reclaim_reg drain_reg
PNR_ENDPOINT_FROM ?= ftq_partial_flush*
$(addprefix pnr-endpoints-,$(PNR_UNITS) dmi_deliver dmi_bpu): pnr-endpoints-%: check-flow
	DMI_ENDPOINTS="$(PNR_ENDPOINTS)" DMI_ENDPOINT_FROM="$(PNR_ENDPOINT_FROM)" $(PNR_MAKE) run RUN_SCRIPT=$(abspath syn/endpoints.tcl) \
	  RUN_LOG_NAME_STEM=1_5_endpoints > /dev/null || { echo "FAIL pnr-endpoints $*: timing stopped"; exit 1; }
	@cat $(PNR_WORK)/$*/reports/asap7/$*/base/synth_endpoints.dat

pnr-summary:
	$(PYTHON) syn/pnr_summary.py $(foreach unit,$(PNR_DESIGN),$(PNR_WORK)/$(unit))

pnr: check-flow
	for unit in $(PNR_DESIGN); do $(MAKE) --no-print-directory pnr-$$unit; done
	$(MAKE) --no-print-directory pnr-summary

# STAGE PORT TIMES
# The WC arrival and slack of every port of a stage in the full block, and
# the worst path through each of its buses part by part, from the netlist of
# make synth, for the split budgets of syn/constraint.sdc. The
# netlist keeps the stage modules as hierarchy, except the TAGE stage, which
# synthesis flattened into its parent, so its ports are named by the pins of
# their neighbours.
PNR_STAGE ?= $(PNR_BPU_STAGES) $(PNR_DELIVER_STAGES)
STA ?= sta
PNR_INSTANCE_dmi_bpu = u_bpu
PNR_INSTANCE_dmi_ubtb = u_bpu/u_p1/u_ubtb
PNR_INSTANCE_dmi_bpu_hist = u_bpu/u_hist
PNR_INSTANCE_dmi_ittage = u_bpu/u_p3/u_ittage
PNR_INSTANCE_dmi_bpu_p1 = u_bpu/u_p1
PNR_INSTANCE_dmi_bpu_p3 = u_bpu/u_p3
PNR_INSTANCE_dmi_ras = u_bpu/u_recover.u_ras
PNR_INSTANCE_dmi_bpu_train = u_bpu/u_tables/u_train
PNR_INSTANCE_dmi_d1 = u_deliver.u_d1
PNR_INSTANCE_dmi_d2 = u_deliver.u_d2
PNR_INSTANCE_dmi_ibuf = u_deliver.u_ibuf
PNR_TABLES = u_bpu/u_tables
PNR_ALIASES_dmi_bpu_tage = lookup_en=$(PNR_TABLES)/lookup_en p1_fire=$(PNR_TABLES)/p1_fire \
  p1_start=$(PNR_TABLES)/p1_start p1_folds=$(PNR_TABLES)/hist_tage_folds \
  bim_row=$(PNR_TABLES)/bim_row use_alt=$(PNR_TABLES)/u_train/use_alt \
  direction=$(PNR_TABLES)/tage_direction provider=$(PNR_TABLES)/tage_provider \
  alt_pred=$(PNR_TABLES)/tage_alt_pred snapshot=$(PNR_TABLES)/tage_snapshot \
  wr_valid=$(PNR_TABLES)/u_train/tage_wr_valid wr_ready=$(PNR_TABLES)/u_train/tage_wr_ready \
  wr_index=$(PNR_TABLES)/tage_wr_index wr_slots=$(PNR_TABLES)/tage_wr_slots \
  wr_entries=$(PNR_TABLES)/tage_wr_entries sweep_valid=$(PNR_TABLES)/table_sweep \
  sweep_row=$(PNR_TABLES)/sweep_count

.PHONY: pnr-port-times

pnr-port-times: check-flow
	@test -f $(SYNTH_RESULTS)/1_2_yosys.v || { echo "FAIL port-times: no netlist, make synth writes it"; exit 1; }
	@command -v $(STA) > /dev/null || { echo "FAIL port-times: $(STA) is not installed"; exit 1; }
	@mkdir -p $(SYNTH_REPORTS)
	@set -o pipefail; libs=$$($(ORFS_MAKE) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	  test -n "$$libs" || { echo "FAIL port-times: no WC libraries from the flow"; exit 1; }; \
	  $(foreach stage,$(PNR_STAGE),PORT_TIMES_INSTANCE_$(stage)="$(PNR_INSTANCE_$(stage))" \
	  PORT_TIMES_ALIASES_$(stage)="$(PNR_ALIASES_$(stage))") \
	  PORT_TIMES_LIBS="$$libs" PORT_TIMES_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
	  PORT_TIMES_SDC=$(SYNTH_RESULTS)/1_synth.sdc PORT_TIMES_TOP=dmi_ifu \
	  PORT_TIMES_STAGES="$(PNR_STAGE)" PORT_TIMES_DIR=$(SYNTH_REPORTS) \
	  nice $(STA) -no_splash -exit syn/port_times.tcl > $(SYNTH_REPORTS)/port_times.log 2>&1 \
	  || { tail -5 $(SYNTH_REPORTS)/port_times.log; echo "FAIL port-times: sta stopped"; exit 1; }
	@for stage in $(PNR_STAGE); do \
	  grep -q "^pass" $(SYNTH_REPORTS)/port_times_$$stage.txt || { grep "^fail" $(SYNTH_REPORTS)/port_times_$$stage.txt; \
	  echo "FAIL port-times: $$stage"; exit 1; }; \
	  echo "$$stage: $(SYNTH_REPORTS)/port_times_$$stage.txt"; done

# GATE LEVEL
# Both runs take the netlist of make synth. They are slow on the full block
# and are not part of CI.
GL_DIR = $(BUILD_DIR)/gl
GL_NETLIST ?= $(SYNTH_RESULTS)/1_2_yosys.v
GL_VARIANT ?= $(SYNTH_VARIANT)
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_LOGIC_CELLS = $(foreach group,AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 \
  SIMPLE_RVT_TT_201020,$(GL_CELL_DIR)/asap7sc7p5t_$(group).v)
GL_MACROS = dv/gl/dmi_gl_sram.v dv/gl/dmi_gl_regfile.v $(sort $(wildcard dv/gl/fake*.v))
GL_PROGRAM ?= callgraph
GL_INSTR ?= 2000
GL_RESET_ARGS ?= +reset_cycles=2 +run_cycles=16
GL_TIME = /usr/bin/time -f "%e s, %M KB peak"

.PHONY: gl-netlist gl-program gl-reset gl-macros

gl-netlist: check-flow
	@test -f $(GL_NETLIST) || { echo "FAIL gl: no netlist $(GL_NETLIST), make synth writes it"; exit 1; }

# The top-level testbench runs the netlist in place of its behavioural IFU.
# The netlist's RTL checkers and the prediction model cannot bind to it.
# Verilator 5.052 takes hours on the full netlist, because its inlining
# decision counts the instances of a cell's type again for every instance.
# An earlier release without that inliner, such as 5.032, can be named here.
# The model is compiled without optimization, which builds about ten times
# faster.
GL_VERILATOR ?= $(VERILATOR)
GL_CXX_OPT = $(foreach flag,FAST SLOW GLOBAL,-MAKEFLAGS OPT_$(flag)=-O0)

gl-program: gl-netlist programs-$(GL_PROGRAM)
	@mkdir -p $(GL_DIR)/program
	@echo "building the netlist testbench, log $(GL_DIR)/program/build.log"
	@$(GL_TIME) -o $(GL_DIR)/program/build.time $(GL_VERILATOR) --binary --timing -j 2 --build-jobs 2 \
	  $(GL_CXX_OPT) -DTB_SELFTEST --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_top -GVARIANT=$(GL_VARIANT) -Mdir $(GL_DIR)/program/obj -o Vtb_top \
	  +incdir+rtl/include -f dv/tb/tb.f dv/gl/tb_gl_ifu.sv $(GL_NETLIST) $(GL_LOGIC_CELLS) \
	  $(GL_CELL_DIR)/dff.v dv/gl/dmi_gl_dff.v $(GL_MACROS) > $(GL_DIR)/program/build.log 2>&1 \
	  || { tail -30 $(GL_DIR)/program/build.log; echo "FAIL gl-program: build failed"; exit 1; }
	@echo "build: $$(cat $(GL_DIR)/program/build.time)"
	$(call run_top,gl_$(GL_PROGRAM),+program=$(PROGRAMS_DIR)/$(GL_PROGRAM)/$(GL_PROGRAM) \
	  +max_instr=$(GL_INSTR),$(GL_TIME) -o $(GL_DIR)/program/run.time $(GL_DIR)/program/obj/Vtb_top,$(GL_DIR)/program)
	@echo "run: $$(cat $(GL_DIR)/program/run.time)"

# Icarus keeps every flop and macro row unknown until reset or a write sets it
gl-reset: gl-netlist
	@command -v iverilog > /dev/null || apt-get install -y iverilog > /dev/null \
	  || { echo "FAIL gl-reset: iverilog is not installed"; exit 1; }
	@mkdir -p $(GL_DIR)/reset
	@echo "building the reset testbench, log $(GL_DIR)/reset/build.log"
	@$(GL_TIME) -o $(GL_DIR)/reset/build.time iverilog -g2012 -I rtl/include -s tb_gl_reset \
	  -o $(GL_DIR)/reset/tb_gl_reset.vvp dv/gl/tb_gl_reset.v $(GL_NETLIST) $(GL_LOGIC_CELLS) \
	  $(GL_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(GL_MACROS) > $(GL_DIR)/reset/build.log 2>&1 \
	  || { tail -30 $(GL_DIR)/reset/build.log; echo "FAIL gl-reset: build failed"; exit 1; }
	@echo "build: $$(cat $(GL_DIR)/reset/build.time)"
	@$(GL_TIME) -o $(GL_DIR)/reset/run.time vvp -n $(GL_DIR)/reset/tb_gl_reset.vvp $(GL_RESET_ARGS) \
	  > $(GL_DIR)/reset/run.log 2>&1; grep -v '^VCD' $(GL_DIR)/reset/run.log | tail -20
	@echo "run: $$(cat $(GL_DIR)/reset/run.time)"
	@grep -q '^PASS gl-reset' $(GL_DIR)/reset/run.log || { echo "FAIL gl-reset: no PASS line"; exit 1; }

# The macro models against the RAM wrappers' own model: the RTL with the
# macro view of the wrappers runs one top-level program with every checker
gl-macros: programs-$(GL_PROGRAM)
	@mkdir -p $(GL_DIR)/macros
	@echo "building the RTL testbench on the macro models, log $(GL_DIR)/macros/build.log"
	@$(VERILATOR) --binary --timing --assert -j 2 --build-jobs 2 -O2 -DDMI_ASAP7_MACROS \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_top -GVARIANT=$(GL_VARIANT) -Mdir $(GL_DIR)/macros/obj -o Vtb_top \
	  -f rtl/dmi_ifu.f $(addprefix -f ,$(TOP_CHECKERS)) -f dv/tlm/bpu.f -f dv/tb/tb.f $(GL_MACROS) \
	  > $(GL_DIR)/macros/build.log 2>&1 \
	  || { tail -30 $(GL_DIR)/macros/build.log; echo "FAIL gl-macros: build failed"; exit 1; }
	$(call run_top,gl_macros_$(GL_PROGRAM),+program=$(PROGRAMS_DIR)/$(GL_PROGRAM)/$(GL_PROGRAM) \
	  +max_instr=$(GL_INSTR),$(GL_DIR)/macros/obj/Vtb_top,$(GL_DIR)/macros)
