export PLATFORM = asap7
export DESIGN_NAME = mth_top
export SDC_FILE = $(SYN_DIR)/mth.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# rows start 6 um from the sides of each macro to leave the router room at
# the dense pins on the side of each RAM
export MACRO_ROWS_HALO_X = 6

# floorplan and placement
export CORE_UTILIZATION = 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 4
export PLACE_DENSITY = 0.55

# the reset is timed from the clock tree on, once it is buffered
export PRE_CTS_TCL = $(SYN_DIR)/reset.tcl

# routed wires add hold time that the estimates before routing lack, so hold
# is repaired with 10 ps in hand
export HOLD_SLACK_MARGIN = 10
