export PLATFORM = asap7

# DESIGN SELECTION
# FY_TOP is a variant top (fy_lpddrc_p4, fy_lpddrc_p3rt) or a single unit
# (fy_sched). FY_PARAMS overrides top-level parameters as NAME=VALUE words.
# FY_NAME names the build folders, so that two configurations of one unit
# can be built side by side.
FY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
FY_TOP ?= fy_lpddrc_p4
FY_PARAMS ?=
FY_NAME ?= $(FY_TOP)

export DESIGN_NAME = $(FY_TOP)
export DESIGN_NICKNAME = $(FY_NAME)
export VERILOG_TOP_PARAMS = $(subst =, ,$(FY_PARAMS))

# SOURCES
# A variant reads its own file list. A unit reads the common cells, every
# package and its own folder, so it builds before it joins a file list.
ifneq ($(filter fy_lpddrc_%,$(FY_TOP)),)
export VERILOG_FILES = $(addprefix $(FY_ROOT)/,$(filter-out +%,$(shell cat $(FY_ROOT)/rtl/$(FY_TOP).f)))
else
export VERILOG_FILES = $(sort $(wildcard $(FY_ROOT)/rtl/common/*.sv) \
	$(wildcard $(FY_ROOT)/rtl/*/*_pkg.sv) \
	$(wildcard $(FY_ROOT)/rtl/$(patsubst fy_%,%,$(FY_TOP))/*.sv))
endif

export VERILOG_INCLUDE_DIRS = $(FY_ROOT)/rtl/common
export VERILOG_DEFINES = -D SYNTHESIS -D FY_ASAP7_MACROS
export SDC_FILE = $(FY_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# A variant top keeps its larger modules, so that abc maps one module at a
# time rather than the whole flattened design in a single run. fy_sched is
# kept the same way, so that its figures match the scheduler inside a variant
# top.
ifneq ($(filter fy_lpddrc_% fy_sched,$(FY_TOP)),)
export SYNTH_HIERARCHICAL = 1
endif
# Left empty on purpose, so adders are mapped by abc with the rest of the logic.
export ADDER_MAP_FILE =

# REGISTER FILE MACROS
FY_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(FY_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
# The fake macros have no layout of their own.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60
# A unit gets its die sized from its pin count where that is the larger.
# Hold is repaired on estimated parasitics, so a margin is kept for the
# extracted ones, which have come out up to 20 ps worse at the fast corner.
ifeq ($(filter fy_lpddrc_%,$(FY_TOP)),)
export PRE_FLOORPLAN_TCL = $(FY_ROOT)/syn/floorplan.tcl
export HOLD_SLACK_MARGIN = 25
# The floorplan step does not see the pin placer's own variables.
export FY_PIN_LAYERS = $(IO_PLACER_H) $(IO_PLACER_V)
endif
