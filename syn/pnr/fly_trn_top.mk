export PLATFORM = asap7
export DESIGN_NAME = fly_trn_top
export DESIGN_NICKNAME = fly_trn_top

# the netlist comes from synthesis of the rtl copy
export SYNTH_NETLIST_FILES ?= $(LAYOUT_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))fly_trn_top_layout.sdc

# code-store ram macro
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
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
