# DESIGN
BKW_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = bkw_bpu
export DESIGN_NICKNAME = bkw_bpu

# The flow starts from our own synthesized netlist and its constraints.
# BKW_SYNTH_DIR is the synthesis folder of the build that calls the flow.
BKW_SYNTH_DIR ?= $(BKW_HOME)/build/synth
export SYNTH_NETLIST_FILES = $(BKW_SYNTH_DIR)/bkw_bpu.v
export SDC_FILE = $(BKW_HOME)/syn/bkw_bpu.sdc

# HIERARCHY
# Synthesis keeps the units of the top as modules, and the layout keeps them
# and their ports, so that the routed netlist can be proved unit by unit.
export OPENROAD_HIERARCHICAL = 1

# A gate copied beside a unit port would give the unit a new port, which the
# unit-by-unit proof of the routed netlist refuses, so repairs copy no gates.
export SKIP_GATE_CLONING = 1

# MACROS
# RAM shapes that synthesis found in the design, listed beside the netlist
BKW_MACROS = $(shell cat $(BKW_SYNTH_DIR)/macros.txt)

export ADDITIONAL_LEFS = $(foreach macro,$(BKW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BKW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros come as abstracts only, so the final layout leaves them empty.
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2

# TIMING REPAIR
# Hold is repaired to 20 ps above zero, because detailed routing took up to 3 ps of hold slack
# at BC after the repair that follows global routing had cleared it (make pnr-check).
export HOLD_SLACK_MARGIN = 20

# CORNERS
# The macro libraries hold one corner, so both corners share them.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# Synthesis gives about 117,000 um2 with the macros (make synth), so this core
# starts near half full and leaves room for buffers and the tree.
export DIE_AREA = 0 0 480 480
export CORE_AREA = 5 5 475 475
export PLACE_DENSITY = 0.60

# HOOKS
# Recovery and removal checks wait for the reset tree, which placement builds.
# make pnr passes a clock-tree hook of its own (tools/), which runs pre_cts.tcl.
export PRE_FLOORPLAN_TCL = $(BKW_HOME)/syn/pre_floorplan.tcl
export PRE_CTS_TCL = $(BKW_HOME)/syn/pre_cts.tcl
export POST_FINAL_REPORT_TCL = $(BKW_HOME)/syn/final_corners.tcl
