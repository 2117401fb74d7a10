export PLATFORM = asap7
export DESIGN_NAME = fly_top
export DESIGN_NICKNAME = fly_top

# the netlist comes from synthesis at the layout's sizes
export SYNTH_NETLIST_FILES ?= $(LAYOUT_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))fly_top_layout.sdc

# microcode ram macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners, each timed for setup and hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.62

# timing repair
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0

# per-corner figures after the final extraction
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corners.tcl
