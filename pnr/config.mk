# DESIGN
# DESIGN_NAME and SYNTH_NETLIST_FILES come from the project Makefile, which
# lays out each build at its reduced size from this one file.
LAYOUT_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

export PLATFORM        = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(LAYOUT_DIR)/nrx.sdc

# CORNERS
# Slow corner for setup and fast corner for hold. The register-file macro
# has one Liberty view, which both corners read.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# HISTOGRAM RAM MACRO
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS  = $(LIB_DIR)/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
# The macro is an abstract with no layout of its own.
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# RESETS
# The reset nets are buffered by the repair after placement, so their
# recovery and removal checks are restored before the clock tree is built.
export PRE_CTS_TCL = $(LAYOUT_DIR)/resets.tcl

# ROUTING
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)/macro_access.tcl

# SIGN-OFF
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
