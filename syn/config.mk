# OpenROAD flow configuration of dmi_ifu on ASAP7

export PLATFORM = asap7

# DMI_DESIGN is dmi_ifu for the full block, or one unit laid out alone
DMI_DESIGN ?= dmi_ifu
export DESIGN_NAME = $(DMI_DESIGN)
export DESIGN_NICKNAME = $(DMI_DESIGN)

DMI_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DMI_FLIST := $(shell awk -v root=$(DMI_ROOT) 'function walk(f,  line) { while ((getline line < f) > 0) { if (line ~ /^-f /) walk(root "/" substr(line, 4)); else if (line ~ /^\+incdir/) continue; else if (line != "") print root "/" line } } BEGIN { walk(root "/rtl/dmi_ifu.f") }')

export VERILOG_FILES = $(DMI_FLIST)
export VERILOG_INCLUDE_DIRS = $(DMI_ROOT)/rtl/include
export VERILOG_DEFINES = -DSYNTHESIS -DDMI_ASAP7_MACROS
DMI_VARIANT ?= 0
DMI_TOP_PARAMS ?= VARIANT $(DMI_VARIANT)
export VERILOG_TOP_PARAMS = $(DMI_TOP_PARAMS)
export SDC_FILE = $(DMI_ROOT)/syn/constraint.sdc
# The flow drops SDC_FILE after synthesis, and the clock tree hook reads it again
export DMI_SDC_FILE = $(SDC_FILE)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= $(if $(filter dmi_ifu,$(DMI_DESIGN)),1,0)

DMI_MACROS = fakeram7_256x256 fakeram7_128x64 fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram7_256x32 \
             fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(DMI_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DMI_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# The unit ports are retimed against the clock tree once it is built, so
# the clock tree step's own timing repair is skipped and global routing
# repairs setup and hold on the retimed ports.
export POST_CTS_TCL = $(DMI_ROOT)/syn/unit_clock.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# Global routing repairs hold with 10 ps beyond the hold uncertainty,
# because detailed routing moves short paths by a few picoseconds after
# that repair (the fence and monitor unit lost 1.1 ps there without it).
export HOLD_SLACK_MARGIN ?= 10

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The instruction buffer is written and read eight entries a cycle, and the
# variant B prefetch buffer (32 x 256 bits) is read on three ports, two of
# them in the cycle of their address. Both stay in flops although they hold
# more than 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 16384
export DMI_FLOP_ARRAYS = dmi_ibuf dmi_pf_buffer

# Macros by type: L1I data, L1I tags with their copy, the main BTB, the
# bimodal table, the TAGE tagged tables and the ITTAGE tables. The regfile count follows the FTQ,
# checkpoint and training record widths.
export DMI_EXPECTED_MACROS = fakeram7_256x256:8 fakeram7_128x64:16 fakeram_256x128:16 fakeram_256x64:10 \
                             fakeram_512x8:8 fakeram7_256x32:48 fakeregfile_64x64:*
