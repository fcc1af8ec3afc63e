# ============================================================================
# config.mk
# OpenROAD flow settings for ASAP7
# ============================================================================

GLJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# The top Makefile passes the top, its file list and the build parameters.
GLJ_TOP ?= glj_top
GLJ_FLIST ?= $(GLJ_ROOT)/rtl/glj_top.f
GLJ_PARAMS ?=

# ============================================================================
# Design
# ============================================================================

export PLATFORM = asap7
export DESIGN_NAME = $(GLJ_TOP)
export DESIGN_NICKNAME = $(GLJ_TOP)
export VERILOG_FILES = $(shell $(GLJ_ROOT)/scripts/flist.sh $(GLJ_FLIST))
export VERILOG_TOP_PARAMS = $(subst =, ,$(GLJ_PARAMS))
export SDC_FILE = $(GLJ_ROOT)/syn/constraints.sdc

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D GLJ_MACROS -D SYNTHESIS

# Units above SYNTH_MINIMUM_KEEP_SIZE stay modules, so the report can count
# every cell of a unit. Flat synthesis leaves most gates without a prefix.
export SYNTH_HIERARCHICAL ?= 1

# The platform adder map is left out, so Yosys keeps its own adders.
export ADDER_MAP_FILE :=

# Constant tables are ROMs, which become logic, so the memory limit is raised
# to let them through. make elab still refuses a writable array over 4096
# bits outside the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 32768

# ============================================================================
# Corners
# ============================================================================

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Macros
# ============================================================================

GLJ_MACROS := fakeregfile_32x46 fakeregfile_128x64 fakeram7_2048x39
GLJ_PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7

export ADDITIONAL_LEFS = $(foreach macro,$(GLJ_MACROS),$(GLJ_PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GLJ_MACROS),$(GLJ_PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# ============================================================================
# Floorplan
# ============================================================================

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# ============================================================================
# Route
# ============================================================================

# Hold is checked again on parasitics extracted after detailed route and
# repaired there with an ECO route, because the clock wire to a register
# file moves its clock arrival by several ps after the global-route repair.
export POST_DETAIL_ROUTE_TCL ?= $(GLJ_ROOT)/scripts/pnr_route_hold.tcl
export GLJ_ROUTE_HOLD_MARGIN ?= 2
