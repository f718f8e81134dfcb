# kb_top or one unit on ASAP7, read by the flow scripts in $FLOW_HOME
# (make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk ...). DESIGN_NAME picks the
# unit and KB_PARAMS its size as name=value pairs. syn/pnr/run.sh runs the flow with it,
# and syn/synth.sh takes its macro list.

KB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME ?= kb_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
# the parts of kb_wmem and kb_supd take the file list of their unit
ifneq ($(filter kb_wmem_% kb_ram_1p,$(DESIGN_NAME)),)
KB_FILELIST ?= rtl/core/kb_wmem.f
endif
ifneq ($(filter kb_supd_%,$(DESIGN_NAME)),)
KB_FILELIST ?= rtl/core/kb_supd.f
endif
KB_FILELIST ?= $(patsubst $(KB_ROOT)/%,%,$(firstword $(wildcard $(KB_ROOT)/rtl/*/$(DESIGN_NAME).f)))
KB_PARAMS ?=
export VERILOG_TOP_PARAMS = $(subst =, ,$(KB_PARAMS))

# sources in file-list order
KB_FILELIST_LINES := $(shell grep -v '^\s*\(//\|$$\)' $(KB_ROOT)/$(KB_FILELIST))
export VERILOG_FILES = $(addprefix $(KB_ROOT)/,$(filter-out +%,$(KB_FILELIST_LINES)))
export VERILOG_INCLUDE_DIRS = $(KB_ROOT)/rtl/include
export SDC_FILE = $(KB_ROOT)/syn/constraints.sdc

# macros the RAM wrappers can instantiate, one name per line
KB_MACROS := $(shell grep -v '^\s*\(\#\|$$\)' $(KB_ROOT)/rtl/ram/macros.txt 2>/dev/null)
KB_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(foreach macro,$(KB_MACROS),$(KB_PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KB_MACROS),$(KB_PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The ingress buffer of kb_rxsync (8 rows of 520 bits) is the one array above 4,096 bits
# left in flops. The limit is raised to its size, so any larger array still fails.
export SYNTH_MEMORY_MAX_BITS = 4160

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# kb_supd and its parts skip resource sharing, as make synth does, because the share pass
# of four carriers was still running after 32 minutes
ifneq ($(filter kb_supd kb_supd_%,$(DESIGN_NAME)),)
export SYNTH_ARGS = -noabc -noshare
endif
export ADDER_MAP_FILE =

# The speed script repeats five rounds of resynthesis in ABC. On kb_bch it took 134 s
# against 55 s for the area script and gained 60 ps of slack, so the area script is
# used to keep the full run near an hour.
export ABC_AREA ?= 1

# In kb_top, identical instances are merged after elaboration and each unit is kept as
# one module, so a unit is mapped once whatever its instance count. A unit alone is
# flattened.
ifeq ($(DESIGN_NAME),kb_top)
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_KEEP_MODULES ?= kb_txfrm kb_enc kb_rxsync kb_syn kb_wmem kb_out kb_sched kb_bch kb_supd kb_regs kb_stat
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
else
export SYNTH_HIERARCHICAL ?= 0
endif
export SYNTH_CANONICALIZE_TCL = $(KB_ROOT)/syn/canonicalize.tcl

# slow corner for timing, fast corner kept for hold in layout
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2

# layout of one unit (make pnr)
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 0

# Hold is repaired to 20 ps above zero, because routing and extraction move the fast
# corner after the last repair.
export HOLD_SLACK_MARGIN = 20

# per-corner slack and routed net counts for syn/pnr/report.py
export POST_FINAL_REPORT_TCL = $(KB_ROOT)/syn/pnr/corners.tcl
