# Synthesis with gatesyn at the ASAP7 slow corner: the router (synth), the link layer (synth-link),
# the all-reduce engine (synth-ar) and each unit alone (synth-unit-NAME)

# Rules here must not become the default goal of the Makefile
synth_saved_goal := $(.DEFAULT_GOAL)

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

# Slow corner (SS, 0.63 V, 100 C), regular threshold cells, then the table macro
SYNTH_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib
SYNTH_LEFS = \
  $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(ASAP7_DIR)/lef/fakeram7_2048x39.lef

# The link layer reads its own file list, and its buffers are three fakeregfile_32x46 each
# instead of the table macro
LINK_F ?= $(KZ_ROOT)/rtl/kz_link.f
SYNTH_LINK_LIBS = $(filter-out %/fakeram7_2048x39.lib,$(SYNTH_LIBS)) $(ASAP7_LIB_DIR)/fakeregfile_32x46.lib
SYNTH_LINK_LEFS = $(filter-out %/fakeram7_2048x39.lef,$(SYNTH_LEFS)) $(ASAP7_DIR)/lef/fakeregfile_32x46.lef

# The all-reduce engine reads its own file list, and its buffers are tiles of the three
# register files
AR_F ?= $(KZ_ROOT)/rtl/kz_ar.f
SYNTH_AR_MACROS := fakeregfile_32x46 fakeregfile_128x64 fakeregfile_64x64
SYNTH_AR_LIBS = $(filter-out %/fakeram7_2048x39.lib,$(SYNTH_LIBS)) \
  $(foreach m,$(SYNTH_AR_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
SYNTH_AR_LEFS = $(filter-out %/fakeram7_2048x39.lef,$(SYNTH_LEFS)) \
  $(foreach m,$(SYNTH_AR_MACROS),$(ASAP7_DIR)/lef/$(m).lef)

# The platform's barred cells, so that layout gets no cell it would refuse
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_DEFINES := KZ_ASAP7_MACROS
SYNTH_EFFORT ?= medium
SYNTH_GOAL ?= balanced
SYNTH_SEED ?= 0
SYNTH_THREADS ?= $(JOBS)

# Another seed keeps its results apart, so that runs can be compared
SYNTH_DIR = $(BUILD_DIR)/synth$(if $(filter-out 0,$(SYNTH_SEED)),/seed$(SYNTH_SEED))

SYNTH_UNITS := kz_input_port kz_route_lookup kz_route_table kz_reconfig_ctrl kz_allocator \
  kz_crossbar kz_output_port kz_local_if kz_regs

# Unit settings: a network port rather than the local one, and no reset in the crossbar, the
# RAM wrapper or the CRC
SYNTH_PARAMS_kz_input_port := PortIndex=1
SYNTH_PARAMS_kz_output_port := PortIndex=1
SYNTH_RESET_kz_crossbar :=
SYNTH_RESET_kz_ram_1r1w :=
SYNTH_RESET_kz_ll_crc :=

# Path classes of the router, each the worst path of its queries. A unit is the first
# instance called u_* in the path of a register or macro. [ends UNIT..] are its
# registers and macros, and [fanin UNIT..] the logic in their fan-in.
SYNTH_CLASSES_kz_router := R6 R7 XBAR
SYNTH_PATHS_R6 := {-through [fanin u_alloc]}
SYNTH_PATHS_R7 := {-through [fanin u_lookup macros]} {-from [ends u_lookup u_table] -to [ends u_in]}
SYNTH_PATHS_XBAR := {-from [ends u_in u_alloc] -to [ends u_out] -avoid [fanin u_alloc]}

# The link layer and its units (kz_ll_*, and the RAM wrapper that only it uses) are
# synthesized with its file list and macro
synth_is_link = $(filter kz_link kz_ll_% kz_ram_1r1w,$(1))
synth_is_ar = $(filter kz_ar kz_ar_%,$(1))
synth_filelist = $(if $(call synth_is_ar,$(1)),$(AR_F),$(if $(call synth_is_link,$(1)),$(LINK_F),$(RTL_F)))
synth_libs = $(if $(call synth_is_ar,$(1)),$(SYNTH_AR_LIBS),$(if $(call synth_is_link,$(1)),$(SYNTH_LINK_LIBS),$(SYNTH_LIBS)))
synth_lefs = $(if $(call synth_is_ar,$(1)),$(SYNTH_AR_LEFS),$(if $(call synth_is_link,$(1)),$(SYNTH_LINK_LEFS),$(SYNTH_LEFS)))

synth_reset = $(if $(filter undefined,$(origin SYNTH_RESET_$(1))),rst_ni,$(SYNTH_RESET_$(1)))

# $(call synth_run,TOP,SDC,OUTDIR)
synth_run = $(GATESYN) $(KZ_ROOT)/tools/synth/kz_synth.tcl \
  -top $(1) -f $(call synth_filelist,$(1)) -sdc $(2) -out $(3) \
  $(addprefix -define ,$(SYNTH_DEFINES)) \
  $(addprefix -param ,$(SYNTH_PARAMS_$(1))) \
  $(addprefix -reset ,$(call synth_reset,$(1))) \
  $(foreach class,$(SYNTH_CLASSES_$(1)),-class '$(class) $(SYNTH_PATHS_$(class))') \
  $(addprefix -lib ,$(call synth_libs,$(1))) \
  $(addprefix -lef ,$(call synth_lefs,$(1))) \
  -rc $(ASAP7_DIR)/setRC.tcl \
  $(foreach pattern,$(SYNTH_DONT_USE),-dont_use '$(pattern)') \
  -effort $(SYNTH_EFFORT) -goal $(SYNTH_GOAL) -seed $(SYNTH_SEED) -threads $(SYNTH_THREADS) \
  $(SYNTH_EXTRA_ARGS) > $(3)/synth.log 2>&1

# $(call synth_report,TOP,OUTDIR,REPORT)
synth_report = python3 $(KZ_ROOT)/tools/synth/kz_synth_report.py $(2) --top $(1) --seed $(SYNTH_SEED) \
  $(addprefix --class ,$(SYNTH_CLASSES_$(1))) -o $(3)

synth_check_kit = test -n "$(FLOW_HOME)" -a -d "$(ASAP7_LIB_DIR)" \
  || (echo "synthesis: FLOW_HOME does not point at the OpenROAD flow with ASAP7"; exit 1)

.PHONY: synth-link synth-ar synth-units

synth:
	@$(synth_check_kit)
	@rm -rf $(SYNTH_DIR)/router $(SYNTH_DIR)/report.txt
	@mkdir -p $(SYNTH_DIR)/router
	@echo "elab: kz_router with $(SYNTH_DEFINES)"
	@$(call elab_lint,kz_router,$(RTL_F),$(addprefix +define+,$(SYNTH_DEFINES)),$(SYNTH_DIR)/router/elab.log) \
	  || (cat $(SYNTH_DIR)/router/elab.log; exit 1)
	@echo "synthesis: kz_router, log in $(SYNTH_DIR)/router/synth.log"
	@$(call synth_run,kz_router,$(KZ_ROOT)/syn/kz_router.sdc,$(SYNTH_DIR)/router) \
	  || (tail -n 40 $(SYNTH_DIR)/router/synth.log; exit 1)
	@$(call synth_report,kz_router,$(SYNTH_DIR)/router,$(SYNTH_DIR)/report.txt)

synth-link:
	@$(synth_check_kit)
	@rm -rf $(SYNTH_DIR)/link
	@mkdir -p $(SYNTH_DIR)/link
	@echo "elab: kz_link with $(SYNTH_DEFINES)"
	@$(call elab_lint,kz_link,$(LINK_F),$(addprefix +define+,$(SYNTH_DEFINES)),$(SYNTH_DIR)/link/elab.log) \
	  || (cat $(SYNTH_DIR)/link/elab.log; exit 1)
	@echo "synthesis: kz_link, log in $(SYNTH_DIR)/link/synth.log"
	@$(call synth_run,kz_link,$(KZ_ROOT)/syn/kz_link.sdc,$(SYNTH_DIR)/link) \
	  || (tail -n 40 $(SYNTH_DIR)/link/synth.log; exit 1)
	@$(call synth_report,kz_link,$(SYNTH_DIR)/link,$(SYNTH_DIR)/link/report.txt)

synth-ar:
	@$(synth_check_kit)
	@rm -rf $(SYNTH_DIR)/ar
	@mkdir -p $(SYNTH_DIR)/ar
	@echo "elab: kz_ar with $(SYNTH_DEFINES)"
	@$(call elab_lint,kz_ar,$(AR_F),$(addprefix +define+,$(SYNTH_DEFINES)),$(SYNTH_DIR)/ar/elab.log) \
	  || (cat $(SYNTH_DIR)/ar/elab.log; exit 1)
	@echo "synthesis: kz_ar, log in $(SYNTH_DIR)/ar/synth.log"
	@$(call synth_run,kz_ar,$(KZ_ROOT)/syn/kz_ar.sdc,$(SYNTH_DIR)/ar) \
	  || (tail -n 40 $(SYNTH_DIR)/ar/synth.log; exit 1)
	@$(call synth_report,kz_ar,$(SYNTH_DIR)/ar,$(SYNTH_DIR)/ar/report.txt)

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

synth-unit-%: FORCE
	@$(synth_check_kit)
	@rm -rf $(SYNTH_DIR)/unit/$*
	@mkdir -p $(SYNTH_DIR)/unit/$*
	@echo "synthesis: $*, log in $(SYNTH_DIR)/unit/$*/synth.log"
	@$(call synth_run,$*,$(KZ_ROOT)/syn/kz_unit.sdc,$(SYNTH_DIR)/unit/$*) \
	  || (tail -n 40 $(SYNTH_DIR)/unit/$*/synth.log; exit 1)
	@$(call synth_report,$*,$(SYNTH_DIR)/unit/$*,$(SYNTH_DIR)/unit/$*/report.txt)

.DEFAULT_GOAL := $(synth_saved_goal)
