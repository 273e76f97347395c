# Kolwezi-RTR link layer on ASAP7, flat, for OpenROAD-flow-scripts

KZ_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../../..)
KZ_PNR_DIR ?= $(KZ_ROOT)/build/pnr_link

export DESIGN_NAME = kz_link
export DESIGN_NICKNAME = kz_link
export PLATFORM = asap7

# Netlist and constraints
export SYNTH_NETLIST_FILES = $(KZ_PNR_DIR)/synth/netlist.v
export SDC_FILE = $(KZ_ROOT)/syn/kz_link.sdc

# The reset is timed from clock tree synthesis on, once placement has buffered it
export PRE_CTS_TCL = $(KZ_ROOT)/syn/kz_link_reset.sdc

# Replay and hold buffers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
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
