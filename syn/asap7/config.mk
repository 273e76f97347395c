# Kolwezi-RTR router on ASAP7, whole router flat, for OpenROAD-flow-scripts

KZ_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)
KZ_PNR_DIR ?= $(KZ_ROOT)/build/pnr

export DESIGN_NAME = kz_router
export DESIGN_NICKNAME = kz_router

# Netlist and constraints
export SYNTH_NETLIST_FILES = $(KZ_PNR_DIR)/synth/netlist.v
export SDC_FILE = $(KZ_ROOT)/syn/kz_router.sdc

# The reset is timed from clock tree synthesis on, once placement has buffered it
export PRE_CTS_TCL = $(KZ_ROOT)/syn/kz_router_reset.sdc

# Table banks
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

include $(KZ_ROOT)/syn/asap7/common.mk
