# Unit testbenches: each folder holds tb.f and a top module named tb_<folder>

UNIT_TESTS := $(notdir $(patsubst %/,%,$(dir $(wildcard $(KZ_ROOT)/dv/unit/*/tb.f))))

.PHONY: test-unit
test-unit: $(foreach t,$(UNIT_TESTS),$(BUILD_DIR)/results/unit_$(t).result)

$(BUILD_DIR)/results/unit_%.result: FORCE
	@mkdir -p $(BUILD_DIR)/results $(BUILD_DIR)/unit/$*
	@cd $(BUILD_DIR)/unit/$* && \
	  if $(call sim_run,$(KZ_ROOT)/dv/unit/$*/tb.f,tb_$*,$(SEED),,$(BUILD_DIR)/unit/$*/sim.log) \
	     && grep -q "TEST PASSED" sim.log; then \
	    echo "PASS unit_$*" > $@; else echo "FAIL unit_$*" > $@; fi
	@cat $@

# Elaboration only, used to tell a mutant that does not build from one that is caught
$(BUILD_DIR)/compile/unit_%.ok: FORCE
	@mkdir -p $(BUILD_DIR)/compile
	@cd $(BUILD_DIR)/compile && $(call sim_compile,$(KZ_ROOT)/dv/unit/$*/tb.f,tb_$*,$(BUILD_DIR)/compile/unit_$*.log)
	@touch $@
