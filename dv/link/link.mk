# Link layer testbench runs: test-link, test-link-verilator and perf-link

LINK_DIR = $(BUILD_DIR)/link
LINK_TB_F := $(KZ_ROOT)/dv/link/tb.f

# $(call link_test,NAME,SEED,PLUSARGS): runs +test=link_NAME
define link_test
LINK_SEED_$(1) := $(2)
LINK_ARGS_$(1) := $(3)
endef

# Bring-up, rates and latency
$(eval $(call link_test,smoke,1,))
$(eval $(call link_test,rate_x4,2,))
$(eval $(call link_test,rate_x2,3,))
$(eval $(call link_test,rate_x1,4,))
$(eval $(call link_test,latency_p1,5,))
$(eval $(call link_test,latency_p3,6,))

# Errors, NAKs and replays
$(eval $(call link_test,crc_one,7,))
$(eval $(call link_test,error_rate,8,))
$(eval $(call link_test,error_burst,9,))
$(eval $(call link_test,nak_lost,10,))
$(eval $(call link_test,nak_lost_range,46,))
$(eval $(call link_test,replay_timer,11,))
$(eval $(call link_test,seq_wrap,12,))
$(eval $(call link_test,replay_count_timer,41,))
$(eval $(call link_test,replay_count_nak,42,))
$(eval $(call link_test,replay_count_mixed,43,))

# Lanes
$(eval $(call link_test,lane_loud_a,13,))
$(eval $(call link_test,lane_loud_b,14,))
$(eval $(call link_test,lane_silent_a,15,))
$(eval $(call link_test,lane_silent_b,16,))
$(eval $(call link_test,lane_second,17,))
$(eval $(call link_test,lane_l4,18,))
$(eval $(call link_test,lane_back,19,))

# Retrains by cause and end
$(eval $(call link_test,retrain_error_a,20,))
$(eval $(call link_test,retrain_error_b,21,))
$(eval $(call link_test,retrain_replay_a,22,))
$(eval $(call link_test,retrain_replay_b,23,))
$(eval $(call link_test,retrain_firmware_a,24,))
$(eval $(call link_test,retrain_firmware_b,25,))
$(eval $(call link_test,retrain_both,26,))
$(eval $(call link_test,retrain_during_replay,27,))
$(eval $(call link_test,retrain_x2,44,))
$(eval $(call link_test,retrain_x1,45,))

# Drops, resets and link control
$(eval $(call link_test,cable_death,28,))
$(eval $(call link_test,direction_death_ab,29,))
$(eval $(call link_test,direction_death_ba,30,))
$(eval $(call link_test,drop_unacked,31,))
$(eval $(call link_test,reset_a,32,))
$(eval $(call link_test,reset_b,33,))
$(eval $(call link_test,not_ready,34,))
$(eval $(call link_test,disable,35,))
$(eval $(call link_test,retrain_limit,36,))
$(eval $(call link_test,train_timeout,37,))
$(eval $(call link_test,enable_skew,38,))
$(eval $(call link_test,regs,39,))
$(eval $(call link_test,irq,40,))

# State controller arcs, started at A or at B
$(eval $(call link_test,disable_train_a,47,))
$(eval $(call link_test,disable_train_b,48,))
$(eval $(call link_test,disable_retrain_a,49,))
$(eval $(call link_test,disable_retrain_b,50,))
$(eval $(call link_test,retrain_lane_a,51,))
$(eval $(call link_test,retrain_lane_b,52,))
$(eval $(call link_test,retrain_last_lane_a,53,))
$(eval $(call link_test,retrain_last_lane_b,54,))
$(eval $(call link_test,retrain_not_ready_a,55,))
$(eval $(call link_test,retrain_not_ready_b,56,))
$(eval $(call link_test,config_back_a,57,))
$(eval $(call link_test,config_back_b,58,))
$(eval $(call link_test,partner_restart_a,59,))
$(eval $(call link_test,partner_restart_b,60,))

# Counterexamples of the link models
$(eval $(call link_test,ack_beyond_send,41,))
$(eval $(call link_test,flag_lost,42,))

# NAK ranges, NAK against timer replay, retrain amid replays, spare and down sets, gap across a retrain
$(eval $(call link_test,nak_wrap,61,))
$(eval $(call link_test,nak_timer_race,62,))
$(eval $(call link_test,retrain_replay_count,63,))
$(eval $(call link_test,spare_set,64,))
$(eval $(call link_test,nak_retrain,65,))

# Random mixes on fixed seeds
$(eval $(call link_test,random_1,101,))
$(eval $(call link_test,random_2,102,))
$(eval $(call link_test,random_3,103,))

LINK_TESTS := smoke rate_x4 rate_x2 rate_x1 latency_p1 latency_p3 crc_one error_rate error_burst \
  nak_lost nak_lost_range replay_timer seq_wrap replay_count_timer replay_count_nak replay_count_mixed lane_loud_a lane_loud_b lane_silent_a lane_silent_b lane_second \
  lane_l4 lane_back retrain_error_a retrain_error_b retrain_replay_a retrain_replay_b \
  retrain_firmware_a retrain_firmware_b retrain_both retrain_during_replay retrain_x2 retrain_x1 \
  cable_death \
  direction_death_ab direction_death_ba drop_unacked reset_a reset_b not_ready disable \
  retrain_limit train_timeout enable_skew regs irq random_1 random_2 random_3 ack_beyond_send flag_lost \
  disable_train_a disable_train_b disable_retrain_a disable_retrain_b retrain_lane_a retrain_lane_b \
  retrain_last_lane_a retrain_last_lane_b retrain_not_ready_a retrain_not_ready_b config_back_a config_back_b \
  partner_restart_a partner_restart_b nak_wrap nak_timer_race retrain_replay_count spare_set nak_retrain

.PHONY: test-link test-link-verilator perf-link

test-link: $(foreach t,$(LINK_TESTS),$(BUILD_DIR)/results/link_$(t).result)

# A test passes when the simulator exits cleanly and the testbench counted no error
LINK_RESULTS := $(foreach t,$(LINK_TESTS),$(BUILD_DIR)/results/link_$(t).result)
$(LINK_RESULTS): $(BUILD_DIR)/results/link_%.result: FORCE
	@mkdir -p $(BUILD_DIR)/results $(LINK_DIR)/$*
	@cd $(LINK_DIR)/$* && \
	  if $(call sim_run,$(LINK_TB_F),tb_link,$(LINK_SEED_$*),+test=link_$* $(LINK_ARGS_$*),$(LINK_DIR)/$*/sim.log) \
	     && grep -q "TEST PASSED" sim.log; then \
	    echo "PASS link_$*" > $@; else echo "FAIL link_$*" > $@; fi
	@cat $@

# Verilator: one binary runs every test and counts line and branch coverage for make coverage
VERILATOR ?= verilator
LINK_VL_DIR = $(LINK_DIR)/vl
LINK_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  --top-module tb_link --x-initial unique -CFLAGS -O1 --coverage-line --coverage-user
LINK_SOURCES := $(wildcard $(KZ_ROOT)/rtl/linklayer/*.sv $(KZ_ROOT)/rtl/common/*.sv $(KZ_ROOT)/rtl/pkg/*.sv \
  $(KZ_ROOT)/rtl/kz_link.f $(KZ_ROOT)/dv/link/*.sv $(KZ_ROOT)/dv/link/*.svh $(KZ_ROOT)/dv/link/*.f)

$(LINK_VL_DIR)/Vtb_link: $(LINK_SOURCES)
	@mkdir -p $(LINK_VL_DIR)
	$(VERILATOR) $(LINK_VL_FLAGS) -f $(LINK_TB_F) -Mdir $(LINK_VL_DIR) > $(LINK_DIR)/vl.log 2>&1 \
	  || (tail -30 $(LINK_DIR)/vl.log; exit 1)

LINK_VL_RESULTS := $(foreach t,$(LINK_TESTS),$(BUILD_DIR)/results/link_vl_$(t).result)
test-link-verilator: $(LINK_VL_RESULTS)

$(LINK_VL_RESULTS): $(BUILD_DIR)/results/link_vl_%.result: $(LINK_VL_DIR)/Vtb_link FORCE
	@mkdir -p $(BUILD_DIR)/results $(LINK_DIR)/vl_run_$*
	@rm -f $(LINK_DIR)/vl_run_$*/coverage.dat
	@cd $(LINK_DIR)/vl_run_$* && \
	  if $< +test=link_$* $(LINK_ARGS_$*) +verilator+seed+$(LINK_SEED_$*) \
	       +verilator+error+limit+100000 > sim.log 2>&1 \
	     && grep -q "TEST PASSED" sim.log && ! grep -q "%Error" sim.log; then \
	    echo "PASS link_vl_$*" > $@; else echo "FAIL link_vl_$*" > $@; fi
	@cat $@

# Measurements. Each run is a test that checks its own targets, with the PHY latency it needs.
LINK_PERF := $(LINK_DIR)/perf
LINK_PERF_RUNS := rate_x4 rate_x2 rate_x1 latency_p1 latency_p3 crc_one_p1 crc_one_p3 error_rate \
  lane_death cable_death enable
LINK_PERF_rate_x4 := 2 +test=link_rate_x4 +phy_latency=1
LINK_PERF_rate_x2 := 3 +test=link_rate_x2 +phy_latency=1
LINK_PERF_rate_x1 := 4 +test=link_rate_x1 +phy_latency=1
LINK_PERF_latency_p1 := 5 +test=link_latency_p1
LINK_PERF_latency_p3 := 6 +test=link_latency_p3
LINK_PERF_crc_one_p1 := 7 +test=link_crc_one +phy_latency=1
LINK_PERF_crc_one_p3 := 7 +test=link_crc_one +phy_latency=3
LINK_PERF_error_rate := 8 +test=link_error_rate +phy_latency=1
LINK_PERF_lane_death := 13 +test=link_lane_loud_a
LINK_PERF_cable_death := 28 +test=link_cable_death
LINK_PERF_enable := 1 +test=link_smoke

perf-link: $(LINK_PERF)/report.txt
	@cat $<
	@! grep -q "run failed" $< || (echo "perf-link: a measurement run failed or missed a target"; exit 1)

$(LINK_PERF)/report.txt: $(foreach r,$(LINK_PERF_RUNS),$(LINK_PERF)/$(r).done)
	@( echo "Link layer measurements"; \
	   for r in $(LINK_PERF_RUNS); do \
	     echo; echo "$$r: $$(grep -h '^test ' $(LINK_PERF)/$$r/sim.log | head -1)"; \
	     grep -h '^RESULT' $(LINK_PERF)/$$r/sim.log | sed 's/^RESULT /  /'; \
	     grep -q "TEST PASSED" $(LINK_PERF)/$$r/sim.log || echo "  run failed, see $(LINK_PERF)/$$r/sim.log"; \
	   done ) > $@.tmp
	@mv $@.tmp $@

$(LINK_PERF)/%.done: FORCE
	@mkdir -p $(LINK_PERF)/$*
	@rm -f $(LINK_PERF)/$*/sim.log
	-cd $(LINK_PERF)/$* && \
	  $(call sim_run,$(LINK_TB_F),tb_link,$(word 1,$(LINK_PERF_$*)),$(wordlist 2,99,$(LINK_PERF_$*)),$(LINK_PERF)/$*/sim.log)
	@touch $@

# Elaboration only, used to tell a mutant that does not build from one that is caught
$(BUILD_DIR)/compile/link_%.ok: FORCE
	@mkdir -p $(BUILD_DIR)/compile
	@cd $(BUILD_DIR)/compile && $(call sim_compile,$(LINK_TB_F),tb_link,$(BUILD_DIR)/compile/link_$*.log)
	@touch $@
