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

# The reset's assertion paths run through the flops' clear-to-output arcs, which
# the timer leaves out unless told and which no written constraint file keeps. The
# reset constraints turn them on for clock tree synthesis, and these hooks for the
# repair after global routing and for the final reports.
export PRE_GLOBAL_ROUTE_TCL = $(KZ_ROOT)/syn/asap7/reset_arcs.tcl
export PRE_FINAL_REPORT_TCL = $(KZ_ROOT)/syn/asap7/reset_arcs.tcl

# Slack of each corner, boundary slacks and unrouted nets, for the report reader
export POST_FINAL_REPORT_TCL = $(KZ_ROOT)/syn/asap7/signoff.tcl
