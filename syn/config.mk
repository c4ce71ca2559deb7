# Brandenburg-EVB layout settings for the reduced build

export PLATFORM = asap7
export DESIGN_NAME = evb_top
export DESIGN_NICKNAME = evb_reduced

# Sources and constraints of the project
EVB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(sort $(wildcard $(EVB_ROOT)/rtl/*.sv))
export VERILOG_INCLUDE_DIRS = $(EVB_ROOT)/rtl
export VERILOG_DEFINES = -DEVB_BUILD_REDUCED
export SDC_FILE = $(EVB_ROOT)/syn/constraints.sdc

# Memory macros that the RAM wrappers may instantiate
EVB_MACROS := $(basename $(notdir $(wildcard $(EVB_ROOT)/rtl/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(EVB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(EVB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The fakeram macros have no layout, so their GDS cells stay empty
export GDS_ALLOW_EMPTY = fake.*

# Timing at the slow and the fast corner
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export PRE_FLOORPLAN_TCL = $(EVB_ROOT)/syn/floorplan_hook.tcl
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Timing repair
# Hold is repaired against estimated wires, and the extracted routes can be
# faster at the fast corner, so repair hold with a margin.
export HOLD_SLACK_MARGIN = 20

# Leave out the flow's metrics reports after each stage. They take minutes at
# this size, and the routed checks report the figures that count.
export SKIP_REPORT_METRICS = 1
