# Formal proofs: each formal/<unit>/<group>.sby is one SymbiYosys job
#
# The first line of a .sby file is "# prove" or "# bmc depth N", then the
# properties it holds. Its script reads the design with
#   read_slang -D SYNTHESIS -D FORMAL -f kz_router.f HARNESS.sv --top HARNESS
# and lists ../../rtl/kz_router.f under [files]. SYNTHESIS keeps the
# simulation assertions out, because Yosys takes no implication. read_slang
# drops the anyconst attribute, so a free constant is a register with no
# initial value that keeps its value.

SBY ?= sby
FORMAL_TIMEOUT ?= 900
FORMAL_DIR := $(BUILD_DIR)/formal
# formal/equiv holds the mutant equivalence proofs, which dv/mutants/run.sh runs
# on a patched copy of the tree
FORMAL_SBY := $(sort $(filter-out $(KZ_ROOT)/formal/equiv/%,$(wildcard $(KZ_ROOT)/formal/*/*.sby)))
FORMAL_JOBS := $(patsubst $(KZ_ROOT)/formal/%.sby,$(FORMAL_DIR)/%/job.done,$(FORMAL_SBY))

# The summary, not make, judges a job, so every job runs to its end under -j
formal: $(FORMAL_JOBS)
	@mkdir -p $(BUILD_DIR)/results
	@if python3 $(KZ_ROOT)/formal/summary.py $(FORMAL_DIR) $(FORMAL_SBY); then \
	  echo "PASS formal" > $(BUILD_DIR)/results/formal.result; \
	else echo "FAIL formal" > $(BUILD_DIR)/results/formal.result; fi
	@cat $(BUILD_DIR)/results/formal.result

# sby takes [files] relative to the folder it starts in, so it starts next to the
# .sby file and writes only into its work folder under the build folder
$(FORMAL_DIR)/%/job.done: $(KZ_ROOT)/formal/%.sby FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	  cd $(dir $<) && timeout --kill-after=10 $(FORMAL_TIMEOUT) \
	    $(SBY) -f -d $(@D)/run $(notdir $<) > $(@D)/sby.log 2>&1; \
	  echo $$? > $(@D)/exit_code; \
	  echo $$(( $$(date +%s) - start )) > $(@D)/seconds
	@touch $@
