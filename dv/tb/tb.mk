# Network testbench runs: test-net (CI), test-net-long, test-net-verilator and perf

NET_DIR = $(BUILD_DIR)/net
NET_TB_F := $(KZ_ROOT)/dv/tb/tb.f
NET_SOURCES := $(wildcard $(KZ_ROOT)/rtl/*/*.sv $(KZ_ROOT)/rtl/*.f $(KZ_ROOT)/dv/tb/*.sv $(KZ_ROOT)/dv/tb/*.svh $(KZ_ROOT)/dv/tb/*.f)

# Builds: network size and router options
NET_DEFINES_2d := +define+KZ_TB_KZ=1
NET_DEFINES_3d := +define+KZ_TB_KZ=4
NET_DEFINES_nodetour := +define+KZ_TB_KZ=1 +define+KZ_DETOUR_TABLE=0
NET_DEFINES_norelay := +define+KZ_TB_KZ=1 +define+KZ_CONTROL_RELAY=0
NET_DEFINES_randinit := $(NET_DEFINES_2d)
NET_DEFINES_single := +define+KZ_TB_KX=1 +define+KZ_TB_KY=1 +define+KZ_TB_KZ=1
NET_DEFINES_link2d := +define+KZ_TB_KZ=1 +define+KZ_TB_LINK_LAYER=1
NET_DEFINES_link3d := +define+KZ_TB_KZ=4 +define+KZ_TB_LINK_LAYER=1

# File list of a build: the link-layer builds add the link files of rtl/kz_link.f that the
# router's list does not already hold, the link testbench's PHY model and the link blocks
NET_LL_F = $(NET_DIR)/tb_link_layer.f
NET_TB_F_link2d = $(NET_LL_F)
NET_TB_F_link3d = $(NET_LL_F)
net_tb_f = $(or $(NET_TB_F_$(1)),$(NET_TB_F))

$(NET_LL_F): $(NET_TB_F) $(KZ_ROOT)/dv/tb/tb_link_layer.f $(KZ_ROOT)/rtl/kz_link.f $(KZ_ROOT)/rtl/kz_router.f
	@mkdir -p $(dir $@)
	@( cat $(NET_TB_F); grep -vxFf $(KZ_ROOT)/rtl/kz_router.f $(KZ_ROOT)/rtl/kz_link.f; \
	   cat $(KZ_ROOT)/dv/tb/tb_link_layer.f ) > $@.tmp
	@mv $@.tmp $@

# $(call net_test,NAME,BUILD,SEED,PLUSARGS)
define net_test
NET_BUILD_$(1) := $(2)
NET_SEED_$(1) := $(3)
NET_ARGS_$(1) := $(4)
endef

# CI tests: the 4x4x1 network on every build, and a short 4x4x4 run
$(eval $(call net_test,smoke,2d,1,+test=smoke))
$(eval $(call net_test,uniform,2d,2,+test=uniform +load=300 +cycles=3000))
$(eval $(call net_test,uniform_fault,2d,3,+test=uniform +load=300 +cycles=2000 +fail_links=1))
$(eval $(call net_test,dead_node,2d,20,+test=uniform +load=300 +cycles=2000 +dead_nodes=1))
$(eval $(call net_test,latency,2d,4,+test=latency))
$(eval $(call net_test,latency_region,2d,5,+test=latency +region=1))
$(eval $(call net_test,back_to_back,2d,6,+test=back_to_back))
$(eval $(call net_test,recovery,2d,7,+test=recovery +threshold=2 +hop_budget=16 +load=600 +cycles=3000))
$(eval $(call net_test,egress_backpressure,2d,8,+test=egress_backpressure))
$(eval $(call net_test,reset_traffic,2d,9,+test=reset_traffic))
$(eval $(call net_test,worked_example,2d,10,+test=worked_example +distance=1))
$(eval $(call net_test,worked_example_d2,2d,11,+test=worked_example +distance=2))
$(eval $(call net_test,link_skew,2d,12,+test=link_skew))
$(eval $(call net_test,random_init,randinit,13,+test=uniform +load=300 +cycles=2000))
$(eval $(call net_test,uniform_3d,3d,14,+test=uniform +load=300 +cycles=1500))
$(eval $(call net_test,nodetour_smoke,nodetour,15,+test=smoke))
$(eval $(call net_test,nodetour_uniform,nodetour,16,+test=uniform +load=300 +cycles=2000 +fail_links=1))
$(eval $(call net_test,nodetour_worked_example,nodetour,17,+test=worked_example +distance=1))
$(eval $(call net_test,norelay_smoke,norelay,18,+test=smoke))
$(eval $(call net_test,norelay_uniform,norelay,19,+test=uniform +load=300 +cycles=2000))

# Link faults at run time, one router reset alone and the target run, on 4x4x1
$(eval $(call net_test,fault_drop_adaptive,2d,40,+test=fault_drop +lane=0 +link_latency=4))
$(eval $(call net_test,fault_drop_adaptive_l6,2d,41,+test=fault_drop +lane=0 +link_latency=6))
$(eval $(call net_test,fault_drop_escape,2d,42,+test=fault_drop +lane=1 +max_beat=3))
$(eval $(call net_test,fault_head,2d,43,+test=fault_head))
$(eval $(call net_test,fault_control,2d,44,+test=fault_control))
$(eval $(call net_test,fault_recovering,2d,45,+test=fault_recovering))
$(eval $(call net_test,fault_flap,2d,46,+test=fault_flap +link_latency=6 +trips=40))
$(eval $(call net_test,fault_flap_seed102,2d,102,+test=fault_flap +link_latency=6 +trips=40))
$(eval $(call net_test,reset_one,2d,47,+test=reset_one))
$(eval $(call net_test,fault_target_2d,2d,48,+test=fault_target +cycles=3000))
$(eval $(call net_test,dead_node_runtime,2d,49,+test=fault_target +dead_node=1 +cycles=3000))
$(eval $(call net_test,fault_sequence,2d,90,+test=fault_sequence))
$(eval $(call net_test,reroute_waiting_head,2d,91,+test=reroute_waiting_head))

# Lane rates over one hop against the credit loop
$(eval $(call net_test,lane_rate_adaptive_l6,2d,92,+test=lane_rate +lane=0 +link_latency=6))
$(eval $(call net_test,lane_rate_adaptive_l4,2d,93,+test=lane_rate +lane=0 +link_latency=4))
$(eval $(call net_test,lane_rate_escape_l6,2d,94,+test=lane_rate +lane=1 +link_latency=6))

# Directed cases for cover points of the test plan
$(eval $(call net_test,cover_bank_commands,2d,110,+test=cover_bank_commands))
$(eval $(call net_test,cover_mailbox_events,2d,111,+test=cover_mailbox_events))
$(eval $(call net_test,norelay_cover_bank_commands,norelay,112,+test=cover_bank_commands))
$(eval $(call net_test,norelay_cover_mailbox_events,norelay,113,+test=cover_mailbox_events))
$(eval $(call net_test,recovery_hop_budget,2d,67,+test=recovery +threshold=64 +hop_budget=2 +load=600 +cycles=3000))

# Region heads whose detour set lost its last live port, with recovery off
$(eval $(call net_test,region_head_link_back,2d,114,+test=region_head_link_back))
$(eval $(call net_test,region_head_commit,2d,115,+test=region_head_commit))

# An adaptive packet beside a saturating escape stream on one input port
$(eval $(call net_test,adaptive_under_escape,2d,116,+test=adaptive_under_escape))

# Port 0 disabled while a packet is split between the egress buffer and an input lane
$(eval $(call net_test,egress_disable,2d,117,+test=egress_disable))
$(eval $(call net_test,egress_disable_hang,2d,118,+test=egress_disable_hang))

NET_TESTS := smoke uniform uniform_fault dead_node latency latency_region back_to_back recovery \
  egress_backpressure reset_traffic worked_example worked_example_d2 link_skew random_init \
  uniform_3d nodetour_smoke nodetour_uniform nodetour_worked_example norelay_smoke norelay_uniform \
  fault_drop_adaptive fault_drop_adaptive_l6 fault_drop_escape fault_head fault_control \
  fault_recovering fault_flap fault_flap_seed102 reset_one fault_target_2d dead_node_runtime \
  fault_sequence reroute_waiting_head lane_rate_adaptive_l6 lane_rate_adaptive_l4 lane_rate_escape_l6 \
  cover_bank_commands cover_mailbox_events norelay_cover_bank_commands norelay_cover_mailbox_events \
  recovery_hop_budget region_head_link_back region_head_commit adaptive_under_escape \
  egress_disable egress_disable_hang

# Longer runs outside CI
$(eval $(call net_test,uniform_3d_long,3d,21,+test=uniform +load=400 +cycles=20000 +max_cycles=100000))
$(eval $(call net_test,uniform_3d_fault,3d,22,+test=uniform +load=300 +cycles=10000 +fail_links=1 +max_cycles=100000))
$(eval $(call net_test,recovery_3d,3d,23,+test=recovery +threshold=2 +hop_budget=16 +load=600 +cycles=5000))
$(eval $(call net_test,latency_3d,3d,24,+test=latency))
$(eval $(call net_test,reset_traffic_3d,3d,25,+test=reset_traffic))
$(eval $(call net_test,link_skew_3d,3d,26,+test=link_skew))

$(eval $(call net_test,fault_target_3d,3d,50,+test=fault_target +load=300 +cycles=6000))
$(eval $(call net_test,dead_node_runtime_3d,3d,51,+test=fault_target +dead_node=1 +load=300 +cycles=6000))
$(eval $(call net_test,reset_one_3d,3d,52,+test=reset_one))
$(eval $(call net_test,fault_drop_3d,3d,53,+test=fault_drop +lane=0 +trips=12))
$(eval $(call net_test,fault_drop_escape_3d,3d,54,+test=fault_drop +lane=1 +max_beat=3 +trips=12))
$(eval $(call net_test,fault_sequence_3d,3d,95,+test=fault_sequence +links=4 +changes=20 +max_cycles=400000))

NET_TESTS_LONG := uniform_3d_long uniform_3d_fault recovery_3d latency_3d reset_traffic_3d link_skew_3d \
  fault_target_3d dead_node_runtime_3d reset_one_3d fault_drop_3d fault_drop_escape_3d fault_sequence_3d

# Network on link layers: lane deaths, bit errors, dead cables and link layer resets
$(eval $(call net_test,link_lane_death,link2d,120,+test=link_lane_death))
$(eval $(call net_test,link_bit_errors,link2d,121,+test=link_bit_errors +cycles=2000))
$(eval $(call net_test,link_cable_death,link2d,122,+test=link_cable_death +cycles=3000))
$(eval $(call net_test,link_lane_silent,link2d,129,+test=link_lane_silent +load=300))
NET_TESTS_LINK := link_lane_death link_bit_errors link_cable_death link_lane_silent
NET_TESTS += $(NET_TESTS_LINK)

$(eval $(call net_test,link_lane_death_3d,link3d,123,+test=link_lane_death +warmup=1000))
$(eval $(call net_test,link_bit_errors_3d,link3d,124,+test=link_bit_errors +cycles=4000))
$(eval $(call net_test,link_cable_death_3d,link3d,125,+test=link_cable_death +cycles=6000))
$(eval $(call net_test,link_direction_death,link2d,126,+test=link_direction_death +cycles=3000))
$(eval $(call net_test,link_reset,link2d,127,+test=link_reset +cycles=3000))
$(eval $(call net_test,link_lane_x1,link2d,128,+test=link_lane_death +lanes=3))
NET_TESTS_LINK_LONG := link_lane_death_3d link_bit_errors_3d link_cable_death_3d link_direction_death \
  link_reset link_lane_x1
NET_TESTS_LONG += $(NET_TESTS_LINK_LONG)

# The link layer's own lines would count in the router's coverage figures
COV_NET_SKIP += $(NET_TESTS_LINK)

# Extra simulator arguments of a test
NET_SIM_ARGS_random_init = $(call net_sim_random_init,$(NET_SEED_random_init))

.PHONY: test-net test-net-long test-net-verilator perf
# Epoch changes, control messages and the local interface
include $(KZ_ROOT)/dv/tb/tb_epoch.mk
NET_TESTS += $(NET_TESTS_EPOCH)
NET_TESTS_LONG += $(NET_TESTS_EPOCH_LONG)

test-net: $(foreach t,$(NET_TESTS),$(BUILD_DIR)/results/net_$(t).result)
test-net-long: $(foreach t,$(NET_TESTS_LONG),$(BUILD_DIR)/results/net_$(t).result)

# A test passes when the simulator exits cleanly and the testbench counted no error
NET_RESULTS := $(foreach t,$(NET_TESTS) $(NET_TESTS_LONG),$(BUILD_DIR)/results/net_$(t).result)
$(NET_RESULTS): $(BUILD_DIR)/results/net_%.result: FORCE
	@mkdir -p $(BUILD_DIR)/results $(NET_DIR)/$*
	@cd $(NET_DIR)/$* && \
	  if $(call net_sim_run,$(call net_tb_f,$(NET_BUILD_$*)),tb_network,$(NET_SEED_$*),$(NET_DEFINES_$(NET_BUILD_$*)) $(NET_SIM_ARGS_$*) $(NET_ARGS_$*),$(NET_DIR)/$*/sim.log) \
	     && grep -q "TEST PASSED" sim.log; then \
	    echo "PASS net_$*" > $@; else echo "FAIL net_$*" > $@; fi
	@cat $@

# Verilator: the router is built once per router build as a library that every node links,
# and each network size links one testbench binary that runs every test of that size. Both
# count line and branch coverage for make coverage.
VERILATOR ?= verilator
NET_VL_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
NET_VL_COMMON := --timing --assert -Wno-fatal --coverage-line --coverage-user --x-initial unique
NET_VL_LIB_FLAGS := --cc $(NET_VL_COMMON) --x-assign unique --lib-create kz_tb_router_lib \
  --top-module kz_tb_router
NET_VL_FLAGS := --cc --exe $(NET_VL_COMMON) --timescale 1ns/1ps --top-module tb_network \
  +define+KZ_TB_ROUTER=kz_tb_router_lib $(KZ_ROOT)/dv/cov/kz_tb_main.cpp
NET_VL_RUN_randinit = +verilator+rand+reset+2

# Router build of each network build, and builds that share a binary
NET_VL_ROUTER_2d := full
NET_VL_ROUTER_3d := full
NET_VL_ROUTER_single := full
NET_VL_ROUTER_nodetour := nodetour
NET_VL_ROUTER_norelay := norelay
NET_VL_ROUTER_randinit := full
NET_VL_ROUTER_link2d := full
NET_VL_ROUTER_link3d := full
NET_VL_SHARE_randinit := 2d
net_vl_binary = $(NET_DIR)/vl_$(or $(NET_VL_SHARE_$(1)),$(1))/Vtb_network
net_vl_library = $(NET_DIR)/vl_router_$(NET_VL_ROUTER_$(1))/libkz_tb_router_lib.a

NET_VL_RTL := $(wildcard $(KZ_ROOT)/rtl/*/*.sv $(KZ_ROOT)/rtl/*.f) $(KZ_ROOT)/dv/tb/kz_tb_router.sv

# The sub-make joins this make's job slots, so -j bounds every build together
$(NET_DIR)/vl_router_%/libkz_tb_router_lib.a: $(NET_VL_RTL)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(NET_VL_LIB_FLAGS) $(DEFINES_$*) -f $(RTL_F) $(KZ_ROOT)/dv/tb/kz_tb_router.sv \
	  -Mdir $(dir $@) > $(NET_DIR)/vl_router_$*.log 2>&1 || (tail -30 $(NET_DIR)/vl_router_$*.log; exit 1)
	$(MAKE) -s -C $(dir $@) -f Vkz_tb_router.mk $(NET_VL_OPT) libkz_tb_router_lib.a \
	  >> $(NET_DIR)/vl_router_$*.log 2>&1 || (tail -30 $(NET_DIR)/vl_router_$*.log; exit 1)

.SECONDEXPANSION:
$(NET_DIR)/vl_%/Vtb_network: $$(call net_vl_library,$$*) $(NET_SOURCES) $(KZ_ROOT)/dv/cov/kz_tb_main.cpp
	@mkdir -p $(dir $@)
	$(VERILATOR) $(NET_VL_FLAGS) $(NET_DEFINES_$*) -f $(call net_tb_f,$*) $(dir $<)kz_tb_router_lib.sv $< $(NET_VL_EXTRA_$*) \
	  -Mdir $(dir $@) > $(NET_DIR)/vl_$*.log 2>&1 || (tail -30 $(NET_DIR)/vl_$*.log; exit 1)
	$(MAKE) -s -C $(dir $@) -f Vtb_network.mk $(NET_VL_OPT) \
	  >> $(NET_DIR)/vl_$*.log 2>&1 || (tail -30 $(NET_DIR)/vl_$*.log; exit 1)

# The link layer is a library as well, because Verilator would otherwise inline a copy of it
# into the testbench for every link end
NET_VL_LINK_DIR = $(NET_DIR)/vl_link_layer
NET_VL_LINK_LIB = $(NET_VL_LINK_DIR)/libkz_tb_link_lib.a
NET_VL_EXTRA_link2d = +define+KZ_TB_LINK=kz_tb_link_lib $(NET_VL_LINK_DIR)/kz_tb_link_lib.sv $(NET_VL_LINK_LIB)
NET_VL_EXTRA_link3d = $(NET_VL_EXTRA_link2d)

$(NET_VL_LINK_LIB): $(NET_VL_RTL)
	@mkdir -p $(dir $@)
	$(VERILATOR) --cc $(NET_VL_COMMON) --x-assign unique --lib-create kz_tb_link_lib --top-module kz_link \
	  -f $(LINK_F) -Mdir $(dir $@) > $(NET_DIR)/vl_link_layer.log 2>&1 || (tail -30 $(NET_DIR)/vl_link_layer.log; exit 1)
	$(MAKE) -s -C $(dir $@) -f Vkz_link.mk $(NET_VL_OPT) libkz_tb_link_lib.a \
	  >> $(NET_DIR)/vl_link_layer.log 2>&1 || (tail -30 $(NET_DIR)/vl_link_layer.log; exit 1)

NET_VL_RESULTS := $(foreach t,$(NET_TESTS),$(BUILD_DIR)/results/net_vl_$(t).result)
test-net-verilator: $(NET_VL_RESULTS)

# Assertion failures in the router count as failures even though the testbench saw none
$(NET_VL_RESULTS): $(BUILD_DIR)/results/net_vl_%.result: $$(call net_vl_binary,$$(NET_BUILD_$$*)) FORCE
	@mkdir -p $(BUILD_DIR)/results $(NET_DIR)/vl_run_$*
	@rm -f $(NET_DIR)/vl_run_$*/coverage.dat
	@cd $(NET_DIR)/vl_run_$* && \
	  if $< $(NET_ARGS_$*) $(NET_VL_RUN_$(NET_BUILD_$*)) +verilator+seed+$(NET_SEED_$*) \
	       +verilator+error+limit+100000 > sim.log 2>&1 \
	     && grep -q "TEST PASSED" sim.log && ! grep -q "%Error" sim.log; then \
	    echo "PASS net_vl_$*" > $@; else echo "FAIL net_vl_$*" > $@; fi
	@cat $@

# Measurements: throughput against load, zero-load latency and simulation speed. Each run is
# in the team simulator, and the speed runs of one router and of 4x4x1 also in Verilator.
NET_PERF := $(NET_DIR)/perf
NET_PERF_RUNS := throughput throughput_fault throughput_runtime_fault latency_2d latency_region \
  latency_3d speed_single speed_2d speed_3d
NET_PERF_RUNS += $(NET_PERF_RUNS_EPOCH)
NET_PERF_RUNS += fault_target node_death fault_sequence
NET_PERF_RUNS += lane_rate_adaptive_l6 lane_rate_adaptive_l4 lane_rate_escape_l6 lane_rate_escape_l4
NET_PERF_SIM_fault_sequence := sim 2d 90 +test=fault_sequence
NET_PERF_SIM_lane_rate_adaptive_l6 := sim 2d 92 +test=lane_rate +check=0 +lane=0 +link_latency=6
NET_PERF_SIM_lane_rate_adaptive_l4 := sim 2d 93 +test=lane_rate +check=0 +lane=0 +link_latency=4
NET_PERF_SIM_lane_rate_escape_l6 := sim 2d 94 +test=lane_rate +check=0 +lane=1 +link_latency=6
NET_PERF_SIM_lane_rate_escape_l4 := sim 2d 96 +test=lane_rate +check=0 +lane=1 +link_latency=4
NET_PERF_SIM_fault_target := sim 3d 50 +test=fault_target +load=300 +cycles=6000
NET_PERF_SIM_node_death := sim 3d 51 +test=fault_target +dead_node=1 +load=300 +cycles=6000
NET_PERF_SIM_throughput := sim 3d 31 +test=throughput +load_first=100 +load_step=100 +load_last=1200
NET_PERF_SIM_throughput_fault := sim 3d 32 +test=throughput +fail_links=1 +load_first=100 +load_step=100 +load_last=1200
NET_PERF_SIM_throughput_runtime_fault := sim 3d 39 +test=fault_throughput +load=500
# The two throughput targets alone, at the offered load of the specification's target
NET_PERF_RUNS += throughput_target throughput_fault_target
NET_PERF_SIM_throughput_target := sim 3d 31 +test=throughput +load_first=500 +load_step=100 +load_last=500
NET_PERF_SIM_throughput_fault_target := sim 3d 32 +test=throughput +fail_links=1 +load_first=500 +load_step=100 +load_last=500
NET_PERF_SIM_latency_2d := sim 2d 33 +test=latency
NET_PERF_SIM_latency_region := sim 2d 34 +test=latency +region=1
NET_PERF_SIM_latency_3d := sim 3d 35 +test=latency
NET_PERF_SIM_speed_single := both single 36 +test=speed +cycles=20000
NET_PERF_SIM_speed_2d := both 2d 37 +test=speed +cycles=4000
NET_PERF_SIM_speed_3d := sim 3d 38 +test=speed +cycles=1000

# Throughput and zero-load latency on link layers
NET_PERF_RUNS += link_uniform link_latency_2d link_latency_3d
NET_PERF_SIM_link_uniform := sim link3d 130 +test=link_uniform +load=500
NET_PERF_SIM_link_latency_2d := sim link2d 131 +test=link_latency
NET_PERF_SIM_link_latency_3d := sim link3d 132 +test=link_latency

net_perf_kind = $(word 1,$(NET_PERF_SIM_$(1)))
net_perf_build = $(word 2,$(NET_PERF_SIM_$(1)))
net_perf_seed = $(word 3,$(NET_PERF_SIM_$(1)))
net_perf_args = $(wordlist 4,99,$(NET_PERF_SIM_$(1)))
net_perf_vl = $(if $(filter both,$(call net_perf_kind,$(1))),$(call net_vl_binary,$(call net_perf_build,$(1))))

perf: $(NET_PERF)/report.txt
	@cat $<
	@! grep -q "run failed" $< || (echo "perf: a measurement run failed"; exit 1)

$(NET_PERF)/report.txt: $(foreach r,$(NET_PERF_RUNS),$(NET_PERF)/$(r).done)
	@( echo "Network measurements"; \
	   for r in $(NET_PERF_RUNS); do \
	     for sim in $(SIM_NAME) verilator; do \
	       [ -f $(NET_PERF)/$$r/$$sim.log ] || continue; \
	       echo; echo "$$r ($$sim): $$(grep -h '^test ' $(NET_PERF)/$$r/$$sim.log)"; \
	       grep -h '^RESULT' $(NET_PERF)/$$r/$$sim.log | sed 's/^RESULT /  /'; \
	       grep -q "TEST PASSED" $(NET_PERF)/$$r/$$sim.log || echo "  run failed, see $(NET_PERF)/$$r/$$sim.log"; \
	     done; \
	   done ) > $@.tmp
	@mv $@.tmp $@

$(NET_PERF)/%.done: $$(call net_perf_vl,$$*) FORCE
	@mkdir -p $(NET_PERF)/$*
	@rm -f $(NET_PERF)/$*/*.log
	-cd $(NET_PERF)/$* && \
	  $(call net_sim_run,$(call net_tb_f,$(call net_perf_build,$*)),tb_network,$(call net_perf_seed,$*),$(NET_DEFINES_$(call net_perf_build,$*)) $(call net_perf_args,$*),$(NET_PERF)/$*/$(SIM_NAME).log)
	-$(if $(call net_perf_vl,$*),cd $(NET_PERF)/$* && $< $(call net_perf_args,$*) \
	  +verilator+seed+$(call net_perf_seed,$*) +verilator+error+limit+100000 > verilator.log 2>&1)
	@touch $@

# The link-layer builds read a generated file list
$(foreach t,$(NET_TESTS) $(NET_TESTS_LONG),$(if $(NET_TB_F_$(NET_BUILD_$(t))),$(BUILD_DIR)/results/net_$(t).result)): $(NET_LL_F)
$(foreach r,$(NET_PERF_RUNS),$(if $(NET_TB_F_$(call net_perf_build,$(r))),$(NET_PERF)/$(r).done)): $(NET_LL_F)
$(NET_DIR)/vl_link2d/Vtb_network $(NET_DIR)/vl_link3d/Vtb_network: $(NET_LL_F) $(NET_VL_LINK_LIB) \
  $(wildcard $(KZ_ROOT)/dv/link/*.sv)

# The network with an all-reduce engine at every node
include $(KZ_ROOT)/dv/tb/tb_ar.mk
