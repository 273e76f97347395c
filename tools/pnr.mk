# Place and route with laypnr under OpenROAD-flow-scripts, equivalence with eqcheck,
# and the gate-level network test in Poppy

pnr_saved_goal := $(.DEFAULT_GOAL)

PNR_DIR = $(BUILD_DIR)/pnr
PNR_CONFIG = $(KZ_ROOT)/syn/asap7/config.mk
PNR_CORES ?= 6
PNR_FLOW_DIR = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW_DIR)/results/asap7/kz_router/base

# The flow runs laypnr in place of openroad. The netlist is copied in as 1_2_yosys.v
# and both synthesis results are named with -o, or each make call would synthesize again.
pnr_flow = cd $(PNR_FLOW_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) KZ_PNR_DIR=$(PNR_DIR) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr-synth pnr-gate pnr-layout pnr-eqcheck pnr-report

# Each step needs the one before, and the checks all run before the verdict
.NOTPARALLEL: pnr
pnr: pnr-synth pnr-gate pnr-layout pnr-eqcheck pnr-report
	@cat $(PNR_DIR)/gate_reset.result $(PNR_DIR)/gate_network.result $(PNR_DIR)/eqcheck.result
	@! grep -q FAIL $(PNR_DIR)/gate_reset.result $(PNR_DIR)/gate_network.result $(PNR_DIR)/eqcheck.result

# Synthesis as in make synth, with the inner stages for the equivalence check and
# no register that stores the complement of its source
pnr-synth: SYNTH_EXTRA_ARGS = -stages $(PNR_DIR)/synth/stages -same_polarity 1
pnr-synth:
	@$(synth_check_kit)
	@rm -rf $(PNR_DIR)/synth
	@mkdir -p $(PNR_DIR)/synth
	@echo "synthesis: kz_router, log in $(PNR_DIR)/synth/synth.log"
	@$(call synth_run,kz_router,$(KZ_ROOT)/syn/kz_router.sdc,$(PNR_DIR)/synth) \
	  || (tail -n 40 $(PNR_DIR)/synth/synth.log; exit 1)

pnr-layout:
	@rm -rf $(PNR_FLOW_DIR)
	@mkdir -p $(PNR_RESULTS)
	cp -p $(PNR_DIR)/synth/netlist.v $(PNR_RESULTS)/1_2_yosys.v
	cp -p $(KZ_ROOT)/syn/kz_router.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "layout: log in $(PNR_DIR)/flow.log"
	@start=$$(date +%s); \
	($(pnr_flow) finish) > $(PNR_DIR)/flow.log 2>&1; status=$$?; \
	echo "layout: exit $$status after $$(( $$(date +%s) - start )) s" | tee $(PNR_DIR)/flow_time.txt; \
	test $$status -eq 0 || (tail -n 40 $(PNR_DIR)/flow.log; exit 1)

# Gate-level runs of the synthesized netlist, renamed so that it can sit beside the RTL
# routers: reset from unknown state, and one network test with node PNR_GATE_NODE as the netlist.
# Seed 3 fails the Y+ link of node 14, so the netlist routes around the fault by its tables.
PNR_GATE_NETLIST = $(PNR_DIR)/gate/kz_router_netlist.v
PNR_GATE_NODE ?= 14
PNR_GATE_SEED ?= 3
PNR_GATE_ARGS ?= +test=uniform +load=300 +cycles=2000 +fail_links=1
PNR_GATE_SIM = -nospecify --threads 2

# $(call pnr_gate_run,NAME,FILELIST,TOP,SEED,ARGS)
pnr_gate_run = mkdir -p $(PNR_DIR)/gate/$(1) && cd $(PNR_DIR)/gate/$(1) && \
  if KZ_GATE_NETLIST=$(PNR_GATE_NETLIST) $(call sim_run,$(2),$(3),$(4),$(PNR_GATE_SIM) $(5),sim.log) \
     && grep -q "TEST PASSED" sim.log; then echo "PASS gate_$(1)"; else echo "FAIL gate_$(1)"; fi \
  > $(PNR_DIR)/gate_$(1).result

pnr-gate:
	@rm -rf $(PNR_DIR)/gate $(PNR_DIR)/gate_*.result
	@mkdir -p $(PNR_DIR)/gate
	@sed '0,/^module kz_router(/s//module kz_router_netlist(/' $(PNR_DIR)/synth/netlist.v > $(PNR_GATE_NETLIST)
	@grep -q '^module kz_router_netlist(' $(PNR_GATE_NETLIST) || (echo "gate: no module kz_router in the netlist"; exit 1)
	@echo "gate: reset from unknown state, log in $(PNR_DIR)/gate/reset/sim.log"
	@$(call pnr_gate_run,reset,$(KZ_ROOT)/dv/gate/reset.f,tb_gate_reset,1,)
	@cat $(PNR_DIR)/gate_reset.result
	@echo "gate: network test, node $(PNR_GATE_NODE) as netlist, log in $(PNR_DIR)/gate/network/sim.log"
	@$(call pnr_gate_run,network,$(KZ_ROOT)/dv/gate/network.f,tb_network,$(PNR_GATE_SEED),\
	  +define+KZ_TB_KZ=1 +define+KZ_TB_GATE_NODE=$(PNR_GATE_NODE) $(PNR_GATE_ARGS))
	@cat $(PNR_DIR)/gate_network.result

# Equivalence of the routed netlist to the RTL, with the table macros compared at their pins.
# eqcheck refuses inputs in its working folder, so they are copied one folder below.
# Reads past the end of a FIFO of ten entries are x in the reference and any value in
# the netlist, so the job takes an x of the reference as a don't-care.
PNR_EQ_DIR = $(PNR_DIR)/eqcheck
PNR_EQ_BUDGET ?= 4200
PNR_EQ_MEMORY ?= 10
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_comma := ,
PNR_EQ_LIBS = $(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(strip $(foreach lib,$(SYNTH_LIBS),'$(lib)')))

pnr-eqcheck:
	@rm -rf $(PNR_EQ_DIR) $(PNR_DIR)/eqcheck.result
	@mkdir -p $(PNR_EQ_DIR)/in
	@cd $(PNR_EQ_DIR) && $(GATESYN) ref --top kz_router $(addprefix --lib ,$(SYNTH_LIBS)) \
	  $(addprefix -D ,$(SYNTH_DEFINES)) --findings in/ref.findings -o in/ref.v -f $(RTL_F) > ref.log 2>&1 \
	  || (tail -n 20 ref.log; exit 1)
	@cp $(PNR_RESULTS)/6_final.v $(PNR_EQ_DIR)/in/net.v
	@cp -r $(PNR_DIR)/synth/stages $(PNR_EQ_DIR)/in/stages
	@( echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: 'kz_router'"; \
	   echo "verilog_design2_top: 'kz_router'"; \
	   echo "liberty_files: [$(PNR_EQ_LIBS)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: dont_care"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: 2"; \
	   echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
	   echo "budget_rss_gb: $(PNR_EQ_MEMORY)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eqcheck.log'" ) > $(PNR_EQ_DIR)/job.yaml
	@echo "eqcheck: routed netlist against the RTL, log in $(PNR_EQ_DIR)/eqcheck.out"
	@cd $(PNR_EQ_DIR) && $(EQCHECK) --config job.yaml > eqcheck.out 2>&1; status=$$?; \
	  if [ $$status -eq 0 ]; then echo "PASS eqcheck"; else echo "FAIL eqcheck: exit $$status"; fi \
	  > $(PNR_DIR)/eqcheck.result
	@cat $(PNR_DIR)/eqcheck.result

pnr-report:
	python3 $(KZ_ROOT)/syn/pnr_report.py $(PNR_FLOW_DIR) --time $(PNR_DIR)/flow_time.txt -o $(PNR_DIR)/report.txt

.DEFAULT_GOAL := $(pnr_saved_goal)
