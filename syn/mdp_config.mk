PN_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export DESIGN_NAME     = pn_mdp
export DESIGN_NICKNAME = pn_mdp
export PLATFORM        = asap7

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES ?= $(PN_SYN_DIR)/../build/pnr_mdp/synth/pn_mdp.v
export SDC_FILE            = $(PN_SYN_DIR)/pn_mdp.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACEMENT_TCL = $(PN_SYN_DIR)/pn_mdp_macros.tcl
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60

# HOOKS
# Recovery and removal of the synchronized reset are timed once placement has
# buffered it, from clock tree synthesis on.
export PRE_CTS_TCL           = $(PN_SYN_DIR)/pnr_time_resets.tcl
export POST_FINAL_REPORT_TCL = $(PN_SYN_DIR)/pnr_signoff.tcl
