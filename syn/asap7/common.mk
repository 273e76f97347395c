# Layout settings shared by every Kolwezi-RTR block on ASAP7

export PLATFORM = asap7

# Macros
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Slack of each corner and unrouted nets, for the report reader
export POST_FINAL_REPORT_TCL = $(KZ_ROOT)/syn/asap7/signoff.tcl
