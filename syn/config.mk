# Winkler-PCU layout settings for the ASAP7 platform of OpenROAD-flow-scripts

export PLATFORM = asap7
export DESIGN_NAME = wk_pcu
export DESIGN_NICKNAME = wk_pcu

# Sources, in the order of the project's file list
export WK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(WK_ROOT)/rtl/,$(filter-out models/%,$(shell grep -v '^[-+/]' $(WK_ROOT)/rtl/wk_pcu.f)))
export SDC_FILE = $(WK_ROOT)/syn/wk_pcu.sdc

# RAM macros behind the wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners: slow for setup, fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export PRE_FLOORPLAN_TCL = $(WK_ROOT)/syn/floorplan.tcl
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Port clocks follow the built tree before each timing repair
export PRE_CTS_TCL = $(WK_ROOT)/syn/port_clock.tcl
export PRE_GLOBAL_ROUTE_TCL = $(WK_ROOT)/syn/port_clock.tcl
