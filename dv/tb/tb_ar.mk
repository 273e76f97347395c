# Network tests with an all-reduce engine at every node, between the host agents and the router.
# Read at the end of tb.mk, after the network rules.

# Builds: a network build and the engine
NET_DEFINES_ar2d := $(NET_DEFINES_2d) +define+KZ_TB_AR=1
NET_DEFINES_ar3d := $(NET_DEFINES_3d) +define+KZ_TB_AR=1
NET_DEFINES_arlink2d := $(NET_DEFINES_link2d) +define+KZ_TB_AR=1

# File list of a build: its network list without the top, the engine's files that the router
# and link layer lists do not already hold, the engine testbench's packages and ours, then the top
NET_AR_F = $(NET_DIR)/tb_ar.f
NET_AR_LINK_F = $(NET_DIR)/tb_ar_link.f
NET_TB_F_ar2d = $(NET_AR_F)
NET_TB_F_ar3d = $(NET_AR_F)
NET_TB_F_arlink2d = $(NET_AR_LINK_F)

define net_ar_list
	@mkdir -p $(dir $@)
	@cat $(KZ_ROOT)/rtl/kz_router.f $(1) > $@.known
	@( grep -v '/tb_network.sv$$' $(1); grep -vxFf $@.known $(KZ_ROOT)/rtl/kz_ar.f; \
	   cat $(KZ_ROOT)/dv/tb/tb_ar.f; grep '/tb_network.sv$$' $(1) ) > $@.tmp
	@rm -f $@.known
	@mv $@.tmp $@
endef

$(NET_AR_F): $(NET_TB_F) $(KZ_ROOT)/dv/tb/tb_ar.f $(AR_F) $(RTL_F)
	$(call net_ar_list,$(NET_TB_F))

$(NET_AR_LINK_F): $(NET_LL_F) $(KZ_ROOT)/dv/tb/tb_ar.f $(AR_F) $(RTL_F)
	$(call net_ar_list,$(NET_LL_F))

# CI: 4x4x1, z links absent
$(eval $(call net_test,ar_smoke,ar2d,200,+test=ar_smoke))
$(eval $(call net_test,ar_types,ar2d,201,+test=ar_types))
$(eval $(call net_test,ar_link_fault,ar2d,202,+test=ar_link_fault +elements=2048))
$(eval $(call net_test,ar_node_death,ar2d,203,+test=ar_node_death +elements=2048))
$(eval $(call net_test,ar_epoch,ar2d,204,+test=ar_epoch +elements=2048))
$(eval $(call net_test,ar_host_load,ar2d,205,+test=ar_host_load +elements=1024 +load=200))
$(eval $(call net_test,ar_link_layer_fault,arlink2d,206,+test=ar_link_fault +elements=2048))
$(eval $(call net_test,ar_link_fault_early,ar2d,207,+test=ar_link_fault +elements=4096 +fault_window=800))

NET_TESTS_AR := ar_smoke ar_types ar_link_fault ar_node_death ar_epoch ar_host_load \
  ar_link_layer_fault ar_link_fault_early

# Longer runs on 4x4x4
$(eval $(call net_test,ar_types_3d,ar3d,210,+test=ar_types +max_elements=4000 +max_cycles=2000000))
$(eval $(call net_test,ar_link_fault_3d,ar3d,211,+test=ar_link_fault +elements=16384 +max_cycles=2000000))
$(eval $(call net_test,ar_node_death_3d,ar3d,212,+test=ar_node_death +elements=16384 +max_cycles=2000000))
$(eval $(call net_test,ar_epoch_3d,ar3d,213,+test=ar_epoch +elements=16384 +max_cycles=2000000))
$(eval $(call net_test,ar_host_load_3d,ar3d,214,+test=ar_host_load +elements=8192 +load=200 +max_cycles=2000000))

$(eval $(call net_test,ar_bandwidth_64k_3d,ar3d,215,+test=ar_bandwidth +bytes=65536 +max_cycles=1000000))

NET_TESTS_AR_LONG := ar_types_3d ar_link_fault_3d ar_node_death_3d ar_epoch_3d ar_host_load_3d \
  ar_bandwidth_64k_3d

# The lists stay out of NET_TESTS, so that make coverage neither counts the engine's lines in
# the router's figures nor builds these binaries
NET_AR_RESULTS := $(foreach t,$(NET_TESTS_AR),$(BUILD_DIR)/results/net_$(t).result)
NET_AR_LONG_RESULTS := $(foreach t,$(NET_TESTS_AR_LONG),$(BUILD_DIR)/results/net_$(t).result)

# Measurements on 4x4x4: bus bandwidth of a 1 MiB fp32 sum, the same with one link down and its
# tables loaded, a 256-byte all-reduce, and a link failing at a random cycle in a 1 MiB
# all-reduce against the fault-free time of the same run, over several seeds
NET_PERF_RUNS_AR := ar_bandwidth ar_bandwidth_fault ar_latency ar_fault_1mib_a ar_fault_1mib_b \
  ar_fault_1mib_c
NET_PERF_RUNS += $(NET_PERF_RUNS_AR)
NET_PERF_SIM_ar_bandwidth := sim ar3d 220 +test=ar_bandwidth +max_cycles=3000000
NET_PERF_SIM_ar_bandwidth_fault := sim ar3d 221 +test=ar_bandwidth +fail_links=1 +max_cycles=3000000
NET_PERF_SIM_ar_latency := sim ar3d 222 +test=ar_latency
NET_PERF_SIM_ar_fault_1mib_a := sim ar3d 223 +test=ar_link_fault +elements=262144 +baseline=1 \
  +fault_window=100000 +coll_limit=1000000 +max_cycles=4000000
NET_PERF_SIM_ar_fault_1mib_b := sim ar3d 224 +test=ar_link_fault +elements=262144 +baseline=1 \
  +fault_window=100000 +coll_limit=1000000 +max_cycles=4000000
NET_PERF_SIM_ar_fault_1mib_c := sim ar3d 225 +test=ar_link_fault +elements=262144 +baseline=1 \
  +fault_window=100000 +coll_limit=1000000 +max_cycles=4000000

# Results, with the network rule's test of a pass, and the perf runs, which read the generated lists
$(NET_AR_RESULTS) $(NET_AR_LONG_RESULTS): $(BUILD_DIR)/results/net_%.result: $(NET_AR_F) $(NET_AR_LINK_F) FORCE
	@mkdir -p $(BUILD_DIR)/results $(NET_DIR)/$*
	@cd $(NET_DIR)/$* && \
	  if $(call net_sim_run,$(call net_tb_f,$(NET_BUILD_$*)),tb_network,$(NET_SEED_$*),$(NET_DEFINES_$(NET_BUILD_$*)) $(NET_SIM_ARGS_$*) $(NET_ARGS_$*),$(NET_DIR)/$*/sim.log) \
	     && grep -q "TEST PASSED" sim.log; then \
	    echo "PASS net_$*" > $@; else echo "FAIL net_$*" > $@; fi
	@cat $@

$(NET_DIR)/perf/report.txt: $(foreach r,$(NET_PERF_RUNS_AR),$(NET_DIR)/perf/$(r).done)
$(foreach r,$(NET_PERF_RUNS_AR),$(NET_DIR)/perf/$(r).done): $(NET_AR_F)

.PHONY: test-net-ar test-net-ar-long
test-net-ar: $(NET_AR_RESULTS)
test-net-ar-long: $(NET_AR_LONG_RESULTS)
test-net: $(NET_AR_RESULTS)
test-net-long: $(NET_AR_LONG_RESULTS)

# Verilator: the engine is a library as well, built once and linked by every node
NET_AR_VL_RESULTS := $(foreach t,$(NET_TESTS_AR),$(BUILD_DIR)/results/net_vl_$(t).result)
$(NET_AR_VL_RESULTS): $(BUILD_DIR)/results/net_vl_%.result: $$(call net_vl_binary,$$(NET_BUILD_$$*)) FORCE
	@mkdir -p $(BUILD_DIR)/results $(NET_DIR)/vl_run_$*
	@rm -f $(NET_DIR)/vl_run_$*/coverage.dat
	@cd $(NET_DIR)/vl_run_$* && \
	  if $< $(NET_ARGS_$*) +verilator+seed+$(NET_SEED_$*) +verilator+error+limit+100000 > sim.log 2>&1 \
	     && grep -q "TEST PASSED" sim.log && ! grep -q "%Error" sim.log; then \
	    echo "PASS net_vl_$*" > $@; else echo "FAIL net_vl_$*" > $@; fi
	@cat $@

.PHONY: test-net-ar-verilator
test-net-ar-verilator: $(NET_AR_VL_RESULTS)

NET_VL_ROUTER_ar2d := full
NET_VL_ROUTER_ar3d := full
NET_VL_ROUTER_arlink2d := full
NET_VL_AR_DIR = $(NET_DIR)/vl_ar_engine
NET_VL_AR_LIB = $(NET_VL_AR_DIR)/libkz_tb_ar_lib.a
NET_VL_AR_EXTRA = +define+KZ_TB_AR_ENGINE=kz_tb_ar_lib $(NET_VL_AR_DIR)/kz_tb_ar_lib.sv $(NET_VL_AR_LIB)
NET_VL_EXTRA_ar2d = $(NET_VL_AR_EXTRA)
NET_VL_EXTRA_ar3d = $(NET_VL_AR_EXTRA)
NET_VL_EXTRA_arlink2d = $(NET_VL_EXTRA_link2d) $(NET_VL_AR_EXTRA)

$(NET_VL_AR_LIB): $(wildcard $(KZ_ROOT)/rtl/allreduce/*.sv $(KZ_ROOT)/rtl/common/*.sv) $(AR_F) \
  $(KZ_ROOT)/dv/tb/kz_tb_ar_engine.sv
	@mkdir -p $(dir $@)
	$(VERILATOR) --cc $(NET_VL_COMMON) --x-assign unique --lib-create kz_tb_ar_lib \
	  --top-module kz_tb_ar_engine $(KZ_ROOT)/rtl/allreduce/kz_ar.vlt -f $(AR_F) \
	  $(KZ_ROOT)/dv/tb/kz_tb_ar_engine.sv -Mdir $(dir $@) > $(NET_DIR)/vl_ar_engine.log 2>&1 \
	  || (tail -30 $(NET_DIR)/vl_ar_engine.log; exit 1)
	$(MAKE) -s -C $(dir $@) -f Vkz_tb_ar_engine.mk $(NET_VL_OPT) libkz_tb_ar_lib.a \
	  >> $(NET_DIR)/vl_ar_engine.log 2>&1 || (tail -30 $(NET_DIR)/vl_ar_engine.log; exit 1)

$(NET_DIR)/vl_ar2d/Vtb_network $(NET_DIR)/vl_ar3d/Vtb_network: $(NET_AR_F) $(NET_VL_AR_LIB) \
  $(wildcard $(KZ_ROOT)/dv/ar/*.sv $(KZ_ROOT)/dv/ar/*.svh)
$(NET_DIR)/vl_arlink2d/Vtb_network: $(NET_AR_LINK_F) $(NET_VL_AR_LIB) $(NET_VL_LINK_LIB) \
  $(wildcard $(KZ_ROOT)/dv/ar/*.sv $(KZ_ROOT)/dv/ar/*.svh $(KZ_ROOT)/dv/link/*.sv)
