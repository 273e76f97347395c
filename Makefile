# Kolwezi-RTR build and test entry points

KZ_ROOT := $(abspath .)
export KZ_ROOT
BUILD_DIR ?= $(KZ_ROOT)/build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

RTL_F := $(KZ_ROOT)/rtl/kz_router.f
LINK_F := $(KZ_ROOT)/rtl/kz_link.f
AR_F := $(KZ_ROOT)/rtl/kz_ar.f

# Shipped builds
BUILDS := full nodetour norelay
DEFINES_full :=
DEFINES_nodetour := +define+KZ_DETOUR_TABLE=0
DEFINES_norelay := +define+KZ_CONTROL_RELAY=0

.PHONY: all ci lint elab test test-unit test-net mutants formal synth model pnr clean
all: lint elab test

# What CI runs: every check, then one summary that counts the unit, network, link
# and all-reduce test results of the simulator and of Verilator and the coverage,
# mutant and formal verdicts. Lint and the synthesis lint stop make on a failure instead.
ci: $(BUILD_DIR)/results/coverage.result $(BUILD_DIR)/results/coverage_link.result mutants formal lint elab test-unit test-net test-link test-ar
	$(KZ_ROOT)/dv/bin/summarize $(BUILD_DIR)/results $(KZ_ROOT)/dv/known_failures.txt

# Lint
# SYNCASYNCNET: assertions sample the asynchronous reset in disable iff
VERILATOR_LINT_FLAGS := --lint-only -Wall -Wno-SYNCASYNCNET
lint: $(addprefix $(BUILD_DIR)/lint/,$(addsuffix .ok,$(BUILDS))) $(BUILD_DIR)/lint/link.ok \
  $(BUILD_DIR)/lint/ar.ok

$(BUILD_DIR)/lint/%.ok: FORCE
	@mkdir -p $(dir $@)
	verilator $(VERILATOR_LINT_FLAGS) $(DEFINES_$*) -f $(RTL_F) --top-module kz_router
	slang --quiet --top kz_router $(subst +define+,-D,$(DEFINES_$*)) -f $(RTL_F)
	@touch $@

$(BUILD_DIR)/lint/link.ok: FORCE
	@mkdir -p $(dir $@)
	verilator $(VERILATOR_LINT_FLAGS) $(KZ_ROOT)/rtl/linklayer/kz_link.vlt -f $(LINK_F) --top-module kz_link
	slang --quiet --top kz_link -f $(LINK_F)
	@touch $@

$(BUILD_DIR)/lint/ar.ok: FORCE
	@mkdir -p $(dir $@)
	verilator $(VERILATOR_LINT_FLAGS) $(KZ_ROOT)/rtl/allreduce/kz_ar.vlt -f $(AR_F) --top-module kz_ar
	slang --quiet --top kz_ar -f $(AR_F)
	@touch $@

# Synthesis lint
elab: $(addprefix $(BUILD_DIR)/elab/,$(addsuffix .ok,$(BUILDS))) $(BUILD_DIR)/elab/link.ok \
  $(BUILD_DIR)/elab/ar.ok

$(BUILD_DIR)/elab/%.ok: FORCE
	@mkdir -p $(dir $@)
	$(call elab_lint,kz_router,$(RTL_F),$(DEFINES_$*),$(BUILD_DIR)/elab/$*.log) || (cat $(BUILD_DIR)/elab/$*.log; exit 1)
	@touch $@

$(BUILD_DIR)/elab/link.ok: FORCE
	@mkdir -p $(dir $@)
	$(call elab_lint,kz_link,$(LINK_F),,$(BUILD_DIR)/elab/link.log) || (cat $(BUILD_DIR)/elab/link.log; exit 1)
	@touch $@

$(BUILD_DIR)/elab/ar.ok: FORCE
	@mkdir -p $(dir $@)
	$(call elab_lint,kz_ar,$(AR_F),,$(BUILD_DIR)/elab/ar.log) || (cat $(BUILD_DIR)/elab/ar.log; exit 1)
	@touch $@

# Tests
include dv/unit/unit.mk
include dv/tb/tb.mk
include dv/link/link.mk
include dv/ar/ar.mk
include dv/cov/cov.mk

# Model checking of the table-epoch protocol, outside CI
include model/model.mk

# Formal proofs of the control units
include $(KZ_ROOT)/formal/formal.mk

test: test-unit test-net test-link test-ar
	$(KZ_ROOT)/dv/bin/summarize $(BUILD_DIR)/results $(KZ_ROOT)/dv/known_failures.txt

# Mutants: one-line faults on copies of the tree, each against the test named in the table
mutants:
	@mkdir -p $(BUILD_DIR)/results
	@if $(KZ_ROOT)/dv/mutants/run.sh $(KZ_ROOT)/dv/mutants/table.tsv $(KZ_ROOT)/dv/mutants/enabled.txt \
	    $(BUILD_DIR)/mutants; then echo "PASS mutants" > $(BUILD_DIR)/results/mutants.result; \
	  else echo "FAIL mutants" > $(BUILD_DIR)/results/mutants.result; fi

clean:
	rm -rf $(BUILD_DIR)

FORCE:
