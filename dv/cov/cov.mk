# Line and branch coverage of rtl/ in Verilator, over the unit testbenches and the network
# tests, merged for each router build, and of the link layer over its own testbenches

COV_DIR = $(BUILD_DIR)/cov
VERILATOR_COVERAGE ?= verilator_coverage
COV_THRESHOLD := 90
COV_EXCLUSIONS := $(KZ_ROOT)/dv/cov/exclusions.txt
COV_POINTS := $(KZ_ROOT)/dv/cov/points_report.py
COV_BUILDS := full nodetour norelay

# Network tests counted for a router build
cov_net_tests = $(foreach t,$(filter-out $(COV_NET_SKIP),$(NET_TESTS)),$(if $(filter $(1),$(NET_VL_ROUTER_$(NET_BUILD_$(t)))),$(t)))

# Unit testbenches counted. The allocator's, the input port's and the registers' take by far
# the longest to build in Verilator (their tasks are copied into every caller), and the network
# tests run all three units. The link layer's units are counted with the link layer, and
# the all-reduce engine's are not counted here, because its lines are not the router's.
COV_UNITS := $(filter-out allocator input_port regs ll_% ar_%,$(UNIT_TESTS))

COV_DATA_full = $(foreach t,$(call cov_net_tests,full),$(NET_DIR)/vl_run_$(t)/coverage.dat) \
  $(foreach t,$(COV_UNITS),$(COV_DIR)/unit_run_$(t)/coverage.dat)
COV_DATA_nodetour = $(foreach t,$(call cov_net_tests,nodetour),$(NET_DIR)/vl_run_$(t)/coverage.dat)
COV_DATA_norelay = $(foreach t,$(call cov_net_tests,norelay),$(NET_DIR)/vl_run_$(t)/coverage.dat)
COV_RESULTS_full = $(foreach t,$(call cov_net_tests,full),$(BUILD_DIR)/results/net_vl_$(t).result) \
  $(foreach t,$(COV_UNITS),$(BUILD_DIR)/results/unit_vl_$(t).result)
COV_RESULTS_nodetour = $(foreach t,$(call cov_net_tests,nodetour),$(BUILD_DIR)/results/net_vl_$(t).result)
COV_RESULTS_norelay = $(foreach t,$(call cov_net_tests,norelay),$(BUILD_DIR)/results/net_vl_$(t).result)

.PHONY: coverage test-unit-verilator

# Unit testbenches, full router build. Verilator copies their tasks into every caller, which
# gives tens of megabytes of C++ for some, so their own code is compiled without optimization.
COV_UNIT_FLAGS := --cc --exe --main $(NET_VL_COMMON) --x-assign unique --timescale 1ns/1ps -o tb
COV_UNIT_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

$(COV_DIR)/unit_%/tb: $(NET_VL_RTL) $$(wildcard $(KZ_ROOT)/dv/unit/$$*/* $(KZ_ROOT)/dv/unit/common/*) \
    $(wildcard $(KZ_ROOT)/dv/tb/*.svh)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(COV_UNIT_FLAGS) --top-module tb_$* -f $(KZ_ROOT)/dv/unit/$*/tb.f -Mdir $(dir $@) \
	  > $(COV_DIR)/unit_$*.log 2>&1 || (tail -30 $(COV_DIR)/unit_$*.log; exit 1)
	$(MAKE) -s -C $(dir $@) -f Vtb_$*.mk $(COV_UNIT_OPT) \
	  >> $(COV_DIR)/unit_$*.log 2>&1 || (tail -30 $(COV_DIR)/unit_$*.log; exit 1)

UNIT_VL_RESULTS := $(foreach t,$(UNIT_TESTS),$(BUILD_DIR)/results/unit_vl_$(t).result)
test-unit-verilator: $(UNIT_VL_RESULTS)

$(UNIT_VL_RESULTS): $(BUILD_DIR)/results/unit_vl_%.result: $(COV_DIR)/unit_%/tb FORCE
	@mkdir -p $(BUILD_DIR)/results $(COV_DIR)/unit_run_$*
	@rm -f $(COV_DIR)/unit_run_$*/coverage.dat
	@cd $(COV_DIR)/unit_run_$* && \
	  if $< +verilator+seed+$(SEED) +verilator+error+limit+100000 > sim.log 2>&1 \
	     && grep -q "TEST PASSED" sim.log && ! grep -q "%Error" sim.log; then \
	    echo "PASS unit_vl_$*" > $@; else echo "FAIL unit_vl_$*" > $@; fi
	@cat $@

# Merged data of a router build. A run that fails still counts, but one that left no data
# stops the merge.
$(COV_DIR)/%.dat: $$(COV_RESULTS_$$*)
	@mkdir -p $(COV_DIR)
	@missing=0; for f in $(COV_DATA_$*); do \
	  [ -s $$f ] || { echo "coverage: no data in $$f"; missing=1; }; done; [ $$missing -eq 0 ]
	@$(VERILATOR_COVERAGE) --write $@ --write-info $(COV_DIR)/$*.info $(COV_DATA_$*) \
	  > $(COV_DIR)/$*.log 2>&1 || (cat $(COV_DIR)/$*.log; rm -f $@; exit 1)

# Network binaries come first in the list, because their builds are the longest. Builds
# whose tests coverage skips are not built.
COV_NET_BINARIES = $(sort $(foreach t,$(filter-out $(COV_NET_SKIP),$(NET_TESTS)), \
  $(if $(NET_VL_ROUTER_$(NET_BUILD_$(t))),$(call net_vl_binary,$(NET_BUILD_$(t))))))

# Figures, exclusions and the test plan's cover points
$(BUILD_DIR)/results/coverage.result: $(COV_NET_BINARIES) $(foreach b,$(COV_BUILDS),$(COV_DIR)/$(b).dat) FORCE
	@verdict=PASS; \
	python3 $(KZ_ROOT)/dv/cov/cov_report.py --root $(KZ_ROOT) --exclusions $(COV_EXCLUSIONS) \
	  --threshold $(COV_THRESHOLD) --uncovered $(COV_DIR)/uncovered.txt \
	  $(foreach b,$(COV_BUILDS),$(b)=$(COV_DIR)/$(b).dat) > $(COV_DIR)/report.txt 2>&1 || verdict=FAIL; \
	echo >> $(COV_DIR)/report.txt; \
	if [ -f $(COV_POINTS) ]; then \
	  echo "Cover points of the test plan" >> $(COV_DIR)/report.txt; \
	  python3 $(COV_POINTS) $(foreach b,$(COV_BUILDS),$(COV_DIR)/$(b).dat) \
	    >> $(COV_DIR)/report.txt 2>&1 || verdict=FAIL; \
	else \
	  echo "FAIL: $(COV_POINTS) is missing, so no cover point was read" >> $(COV_DIR)/report.txt; \
	  verdict=FAIL; \
	fi; \
	cat $(COV_DIR)/report.txt; \
	echo "$$verdict coverage" > $@

coverage: $(BUILD_DIR)/results/coverage.result $(BUILD_DIR)/results/coverage_link.result
	@grep -q "^PASS" $(BUILD_DIR)/results/coverage.result
	@grep -q "^PASS" $(BUILD_DIR)/results/coverage_link.result

# Link layer: every test of LINK_TESTS from the one Verilator binary of test-link-verilator,
# and the unit testbenches of the CRC and the receiver
COV_LINK_UNITS := ll_crc ll_rx
COV_LINK_SCOPE := 'rtl/linklayer/*' rtl/common/kz_ram_1r1w.sv
COV_LINK_POINTS := $(KZ_ROOT)/dv/cov/points/link_points.txt
COV_LINK_KNOWN := $(KZ_ROOT)/dv/cov/points/link_known.txt
COV_LINK_DATA = $(foreach t,$(LINK_TESTS),$(LINK_DIR)/vl_run_$(t)/coverage.dat) \
  $(foreach t,$(COV_LINK_UNITS),$(COV_DIR)/unit_run_$(t)/coverage.dat)
COV_LINK_RESULTS = $(LINK_VL_RESULTS) \
  $(foreach t,$(COV_LINK_UNITS),$(BUILD_DIR)/results/unit_vl_$(t).result)

$(COV_DIR)/link.dat: $(COV_LINK_RESULTS)
	@mkdir -p $(COV_DIR)
	@missing=0; for f in $(COV_LINK_DATA); do \
	  [ -s $$f ] || { echo "coverage: no data in $$f"; missing=1; }; done; [ $$missing -eq 0 ]
	@$(VERILATOR_COVERAGE) --write $@ --write-info $(COV_DIR)/link.info $(COV_LINK_DATA) \
	  > $(COV_DIR)/link.log 2>&1 || (cat $(COV_DIR)/link.log; rm -f $@; exit 1)

# Cover points are read from the link testbench's runs only, the unit testbenches have none
$(BUILD_DIR)/results/coverage_link.result: $(COV_DIR)/link.dat FORCE
	@verdict=PASS; \
	python3 $(KZ_ROOT)/dv/cov/cov_report.py --root $(KZ_ROOT) --exclusions $(COV_EXCLUSIONS) \
	  --threshold $(COV_THRESHOLD) --uncovered $(COV_DIR)/link_uncovered.txt --by-file \
	  $(foreach p,$(COV_LINK_SCOPE),--scope $(p)) link=$(COV_DIR)/link.dat \
	  > $(COV_DIR)/link_report.txt 2>&1 || verdict=FAIL; \
	echo >> $(COV_DIR)/link_report.txt; \
	echo "Cover points of the link test plan" >> $(COV_DIR)/link_report.txt; \
	python3 $(COV_POINTS) --points $(COV_LINK_POINTS) --known $(COV_LINK_KNOWN) \
	  $(foreach t,$(LINK_TESTS),$(LINK_DIR)/vl_run_$(t)/coverage.dat) \
	  >> $(COV_DIR)/link_report.txt 2>&1 || verdict=FAIL; \
	cat $(COV_DIR)/link_report.txt; \
	echo "$$verdict coverage_link" > $@
