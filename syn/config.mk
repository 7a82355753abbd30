export PLATFORM    = asap7
export DESIGN_NAME ?= kk_fel_top

export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# bank macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
# The macro has a typical corner only, and both corners take it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# hooks
export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))floorplan.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
