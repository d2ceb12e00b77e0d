# =============================================================================
# config.mk : OpenROAD flow settings for ASAP7
# =============================================================================

PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design and file list, whole block by default or one unit at a time
JM_TOP       ?= jm_top
JM_FILE_LIST ?= $(PROJECT_ROOT)/rtl/jm_top.f

# Expands nested -f entries; paths in the lists are relative to the project
read_files = $(foreach entry,$(shell sed -e 's/\/\/.*//' -e 's/^-f[[:space:]]*/@/' $(1)), \
               $(if $(filter @%,$(entry)), \
                 $(call read_files,$(PROJECT_ROOT)/$(patsubst @%,%,$(entry))), \
                 $(PROJECT_ROOT)/$(entry)))

export PLATFORM         = asap7
export DESIGN_NAME      = $(JM_TOP)
export DESIGN_NICKNAME  = $(JM_TOP)
export VERILOG_FILES    = $(strip $(call read_files,$(JM_FILE_LIST)))
export SDC_FILE         = $(PROJECT_ROOT)/syn/jm_top.sdc
export JM_SYN_DIR       = $(PROJECT_ROOT)/syn

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

include $(PROJECT_ROOT)/syn/macros.mk

export ADDITIONAL_LEFS  = $(foreach macro,$(JM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)

# Each macro, the register files included, has one timing library, typical
# at 0.7 V and 25 C, so both corners read the same file
export ADDITIONAL_LIBS  = $(foreach macro,$(JM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Register file pins reached from outside the macro only, so that no via
# lands next to its supply straps
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/jm_macro_snap.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/syn/jm_macro_block.tcl

# Port delays counted from the unit's own clock tree once it is built
export PRE_CTS_TCL          = $(PROJECT_ROOT)/syn/jm_port_clock.tcl

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export NUM_CORES        ?= 4

# Hold is repaired with estimated wires, and the routed wires of a register
# file's write data took 1.2 ps of the fast corner's margin, so repair aims
# 5 ps past the hold time. In jm_verdict and jm_flowctx a register to that
# write data through one inverter still missed by 5.1 ps and 3.0 ps after
# routing, and in jm_parse a register to register path by 5.0 ps, so repair
# aims 20 ps past the hold time there. jm_engine's window store takes its
# write data the same way and keeps the same margin.
HOLD_MARGIN_UNITS := jm_verdict jm_parse jm_flowctx jm_engine

# With 20 ps, jm_parse missed by 1.2 ps at BC on that kind of write data
# path, whose macro sees the clock 56 ps after the register, so repair aims
# 30 ps past the hold time there.
ifeq ($(DESIGN_NAME),jm_parse)
export HOLD_SLACK_MARGIN ?= 30
endif
ifneq ($(filter $(DESIGN_NAME),$(HOLD_MARGIN_UNITS)),)
export HOLD_SLACK_MARGIN ?= 20
endif
export HOLD_SLACK_MARGIN ?= 5

# The RAM wrappers tie every write mask pin of the register file macros
# high. One tie cell per pin would put 64 tie cells at the pin edge of each
# macro, so the tie net is left whole for repair to buffer.
export SKIP_REPAIR_TIE_FANOUT = 1

# The units have thousands of ports, so pins may take every track
export PLACE_PINS_ARGS  ?= -min_distance 1 -min_distance_in_tracks
