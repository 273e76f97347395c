# All-reduce engine testbench runs: test-ar, test-ar-verilator and perf-ar

AR_DIR = $(BUILD_DIR)/ar
AR_TB_F ?= $(KZ_ROOT)/dv/ar/tb.f

# Engines in the build: a test that needs fewer runs faster in a smaller build
AR_DEFINES = +define+KZ_AR_TB_ENGINES=$(or $(AR_ENGINES_$(1)),16)

# $(call ar_test,NAME,ENGINES,SEED,PLUSARGS): runs +test=ar_NAME
define ar_test
AR_ENGINES_$(1) := $(2)
AR_SEED_$(1) := $(3)
AR_ARGS_$(1) := $(4)
endef

# Bring-up, types and operations
$(eval $(call ar_test,smoke,2,1,))
$(eval $(call ar_test,int32_sum,4,2,))
$(eval $(call ar_test,int32_max,4,3,))
$(eval $(call ar_test,int32_min,4,4,))
$(eval $(call ar_test,fp32_sum,4,5,))
$(eval $(call ar_test,fp32_max,4,6,))
$(eval $(call ar_test,fp32_min,4,7,))
$(eval $(call ar_test,bf16_sum,4,8,))
$(eval $(call ar_test,bf16_max,4,9,))
$(eval $(call ar_test,bf16_min,4,10,))

# Rings, shapes and layouts
$(eval $(call ar_test,ring_1,4,11,))
$(eval $(call ar_test,ring_2,2,12,))
$(eval $(call ar_test,ring_3,3,13,))
$(eval $(call ar_test,ring_16,16,14,))
$(eval $(call ar_test,shape_4x4x1,16,15,))
$(eval $(call ar_test,shape_1x4x4,16,16,))
$(eval $(call ar_test,shape_4x1x4,16,17,))
$(eval $(call ar_test,copy,1,18,))
$(eval $(call ar_test,copy_in_place,1,19,))
$(eval $(call ar_test,in_place,8,20,))
$(eval $(call ar_test,apart,8,21,))
$(eval $(call ar_test,uneven,3,22,))
$(eval $(call ar_test,empty_chunks,16,23,))
$(eval $(call ar_test,back_to_back,4,24,))
$(eval $(call ar_test,grid_scattered,16,25,))
$(eval $(call ar_test,addr_carry,4,64,))

# Transport
$(eval $(call ar_test,drop,8,30,))
$(eval $(call ar_test,reorder,8,31,))
$(eval $(call ar_test,late,8,32,))
$(eval $(call ar_test,transport_mix,8,33,))
$(eval $(call ar_test,late_doorbell,4,34,))
$(eval $(call ar_test,partner_behind,8,35,))
$(eval $(call ar_test,stale,4,36,))
$(eval $(call ar_test,ejected,8,37,))
$(eval $(call ar_test,drop_heavy,8,38,))
$(eval $(call ar_test,late_wait,4,55,))
$(eval $(call ar_test,host_load,16,39,))
$(eval $(call ar_test,backpressure,8,54,))

# Errors, halt and reset
$(eval $(call ar_test,err_retry,4,40,))
$(eval $(call ar_test,err_probe,4,41,))
$(eval $(call ar_test,err_memory_read,8,42,))
$(eval $(call ar_test,err_memory_write,8,43,))
$(eval $(call ar_test,err_descriptor,2,44,))
$(eval $(call ar_test,err_firmware,4,45,))
$(eval $(call ar_test,err_firmware_first,4,53,))
$(eval $(call ar_test,err_firmware_idle,2,46,))
$(eval $(call ar_test,err_flood_halt,8,47,))
$(eval $(call ar_test,reset_one,4,48,))
$(eval $(call ar_test,apb_first_cycle,2,49,))
$(eval $(call ar_test,regs,2,50,))
$(eval $(call ar_test,irq,2,51,))
$(eval $(call ar_test,host_coll_bit,4,52,))

# Reported faults
$(eval $(call ar_test,comm_queue,3,56,))
$(eval $(call ar_test,retry_reply,2,57,))
$(eval $(call ar_test,fail_no_send,3,6,))
$(eval $(call ar_test,relay_halt_clear,2,59,))
$(eval $(call ar_test,ack_repeat,4,60,))
$(eval $(call ar_test,host_ninth_beat,2,61,))
$(eval $(call ar_test,reset_ready,2,62,))
$(eval $(call ar_test,retx_wrap,2,63,))
$(eval $(call ar_test,abort_held_packet,4,65,))
$(eval $(call ar_test,late_small_chunks,4,66,))

# Counters and the abort flood
$(eval $(call ar_test,counters,4,67,))
$(eval $(call ar_test,flood_ring_one,4,68,))

# Random mixes on fixed seeds
$(eval $(call ar_test,random_1,16,101,))
$(eval $(call ar_test,random_2,16,102,))
$(eval $(call ar_test,random_3,16,103,))
$(eval $(call ar_test,random_4,16,104,))
$(eval $(call ar_test,random_5,16,105,))
$(eval $(call ar_test,random_6,16,106,))

AR_TESTS := smoke int32_sum int32_max int32_min fp32_sum fp32_max fp32_min bf16_sum bf16_max bf16_min \
  ring_1 ring_2 ring_3 ring_16 shape_4x4x1 shape_1x4x4 shape_4x1x4 copy copy_in_place in_place apart \
  uneven empty_chunks back_to_back grid_scattered addr_carry drop reorder late transport_mix late_doorbell \
  partner_behind stale ejected drop_heavy late_wait host_load backpressure err_retry err_probe \
  err_memory_read err_memory_write err_descriptor err_firmware err_firmware_first err_firmware_idle \
  err_flood_halt reset_one apb_first_cycle regs irq host_coll_bit \
  comm_queue retry_reply fail_no_send relay_halt_clear ack_repeat host_ninth_beat reset_ready retx_wrap \
  abort_held_packet late_small_chunks counters flood_ring_one \
  random_1 random_2 random_3 random_4 random_5 random_6

.PHONY: test-ar test-ar-verilator perf-ar

test-ar: $(foreach t,$(AR_TESTS),$(BUILD_DIR)/results/ar_$(t).result)

# A test passes when the simulator exits cleanly and the testbench counted no error
AR_RESULTS := $(foreach t,$(AR_TESTS),$(BUILD_DIR)/results/ar_$(t).result)
$(AR_RESULTS): $(BUILD_DIR)/results/ar_%.result: FORCE
	@mkdir -p $(BUILD_DIR)/results $(AR_DIR)/$*
	@cd $(AR_DIR)/$* && \
	  if $(call sim_run,$(AR_TB_F),tb_ar,$(AR_SEED_$*),$(call AR_DEFINES,$*) +test=ar_$* $(AR_ARGS_$*),$(AR_DIR)/$*/sim.log) \
	     && grep -q "TEST PASSED" sim.log; then \
	    echo "PASS ar_$*" > $@; else echo "FAIL ar_$*" > $@; fi
	@cat $@

# Verilator: one binary of 16 engines runs every test
VERILATOR ?= verilator
AR_VL_DIR = $(AR_DIR)/vl
AR_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  --top-module tb_ar --x-initial unique -CFLAGS -O1 --coverage-line --coverage-user
AR_SOURCES := $(wildcard $(KZ_ROOT)/rtl/allreduce/*.sv $(KZ_ROOT)/rtl/common/*.sv $(KZ_ROOT)/rtl/pkg/*.sv \
  $(KZ_ROOT)/rtl/regs/*.sv $(KZ_ROOT)/rtl/kz_ar.f $(KZ_ROOT)/dv/ar/*.sv $(KZ_ROOT)/dv/ar/*.svh $(KZ_ROOT)/dv/ar/*.f)

$(AR_VL_DIR)/Vtb_ar: $(AR_SOURCES)
	@mkdir -p $(AR_VL_DIR)
	$(VERILATOR) $(AR_VL_FLAGS) -f $(AR_TB_F) -Mdir $(AR_VL_DIR) > $(AR_DIR)/vl.log 2>&1 \
	  || (tail -30 $(AR_DIR)/vl.log; exit 1)

AR_VL_RESULTS := $(foreach t,$(AR_TESTS),$(BUILD_DIR)/results/ar_vl_$(t).result)
test-ar-verilator: $(AR_VL_RESULTS)

$(AR_VL_RESULTS): $(BUILD_DIR)/results/ar_vl_%.result: $(AR_VL_DIR)/Vtb_ar FORCE
	@mkdir -p $(BUILD_DIR)/results $(AR_DIR)/vl_run_$*
	@rm -f $(AR_DIR)/vl_run_$*/coverage.dat
	@cd $(AR_DIR)/vl_run_$* && \
	  if $< +test=ar_$* $(AR_ARGS_$*) +verilator+seed+$(AR_SEED_$*) \
	       +verilator+error+limit+100000 > sim.log 2>&1 \
	     && grep -q "TEST PASSED" sim.log && ! grep -q "%Error" sim.log; then \
	    echo "PASS ar_vl_$*" > $@; else echo "FAIL ar_vl_$*" > $@; fi
	@cat $@

# Measurements: bus bandwidth of a 1 MiB fp32 sum and the time of a 256-byte all-reduce,
# both on 4x4 engines at a memory latency of 100 cycles
AR_PERF := $(AR_DIR)/perf
AR_PERF_RUNS := bandwidth latency
AR_PERF_bandwidth := 60 +test=ar_perf_bandwidth +mem_latency=100 +max_cycles=6000000
AR_PERF_latency := 61 +test=ar_perf_latency +mem_latency=100

perf-ar: $(AR_PERF)/report.txt
	@cat $<
	@! grep -q "run failed" $< || (echo "perf-ar: a measurement run failed"; exit 1)

$(AR_PERF)/report.txt: $(foreach r,$(AR_PERF_RUNS),$(AR_PERF)/$(r).done)
	@( echo "All-reduce engine measurements"; \
	   for r in $(AR_PERF_RUNS); do \
	     echo; echo "$$r: $$(grep -h '^test ' $(AR_PERF)/$$r/sim.log | head -1)"; \
	     grep -h '^RESULT' $(AR_PERF)/$$r/sim.log | sed 's/^RESULT /  /'; \
	     grep -q "TEST PASSED" $(AR_PERF)/$$r/sim.log || echo "  run failed, see $(AR_PERF)/$$r/sim.log"; \
	   done ) > $@.tmp
	@mv $@.tmp $@

$(AR_PERF)/%.done: FORCE
	@mkdir -p $(AR_PERF)/$*
	@rm -f $(AR_PERF)/$*/sim.log
	-cd $(AR_PERF)/$* && \
	  $(call sim_run,$(AR_TB_F),tb_ar,$(word 1,$(AR_PERF_$*)),+define+KZ_AR_TB_ENGINES=16 $(wordlist 2,99,$(AR_PERF_$*)),$(AR_PERF)/$*/sim.log)
	@touch $@

# Elaboration only
$(BUILD_DIR)/compile/ar.ok: FORCE
	@mkdir -p $(BUILD_DIR)/compile
	@cd $(BUILD_DIR)/compile && $(call sim_compile,$(AR_TB_F),tb_ar,$(BUILD_DIR)/compile/ar.log) \
	  || (tail -30 $(BUILD_DIR)/compile/ar.log; exit 1)
	@touch $@

# The mutants tell a fault that does not build from one that a test catches by this rule
$(BUILD_DIR)/compile/ar_%.ok: $(BUILD_DIR)/compile/ar.ok
	@touch $@
