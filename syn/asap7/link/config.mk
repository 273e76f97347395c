# Kolwezi-RTR link layer on ASAP7, flat, for OpenROAD-flow-scripts

KZ_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../../..)
KZ_PNR_DIR ?= $(KZ_ROOT)/build/pnr_link

export DESIGN_NAME = kz_link
export DESIGN_NICKNAME = kz_link

# Netlist and constraints
export SYNTH_NETLIST_FILES = $(KZ_PNR_DIR)/synth/netlist.v
export SDC_FILE = $(KZ_ROOT)/syn/kz_link.sdc

# The reset is timed from clock tree synthesis on, once placement has buffered it
export PRE_CTS_TCL = $(KZ_ROOT)/syn/kz_link_reset.sdc

# Replay and hold buffers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

include $(KZ_ROOT)/syn/asap7/common.mk
