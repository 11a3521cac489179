export PLATFORM = asap7

export DESIGN_NAME ?= gm_cfg
export DESIGN_NICKNAME = $(DESIGN_NAME)
export FLOW_VARIANT ?= base

export SYNTH_NETLIST_FILES ?= $(GM_PNR_DIR)/synth/netlist.v
export SDC_FILE = $(GM_ROOT)/syn/gm_ifu.sdc

# fakeram macros behind the RAM wrappers
GM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeram_256x128
export ADDITIONAL_LEFS = $(foreach macro,$(GM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10
export MACRO_PLACE_HALO = 2 2

# timing repair
# Hold aims 40 ps above zero because the extracted parasitics of the routed block left RAM
# data pins about 20 ps short of the global-route estimate that the repair works on.
export HOLD_SLACK_MARGIN ?= 40
export SETUP_SLACK_MARGIN ?= 0
export POST_CTS_TCL = $(GM_ROOT)/syn/gm_post_cts.tcl
export POST_GLOBAL_ROUTE_TCL = $(GM_ROOT)/syn/gm_post_grt.tcl

# signoff figures of the routed block
export POST_FINAL_REPORT_TCL = $(GM_ROOT)/syn/gm_signoff.tcl
