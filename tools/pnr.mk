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

# Link layer: the same steps for kz_link, with its own layout settings and
# constraints, in build/pnr_link

PNR_LINK_DIR = $(BUILD_DIR)/pnr_link
PNR_LINK_CONFIG = $(KZ_ROOT)/syn/asap7/link/config.mk
PNR_LINK_FLOW_DIR = $(PNR_LINK_DIR)/flow
PNR_LINK_RESULTS = $(PNR_LINK_FLOW_DIR)/results/asap7/kz_link/base
PNR_LINK_CHECKS = $(addprefix $(PNR_LINK_DIR)/,gate_reset.result gate_link.result eqcheck.result)

pnr_link_flow = cd $(PNR_LINK_FLOW_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_LINK_CONFIG) KZ_PNR_DIR=$(PNR_LINK_DIR) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  -o $(PNR_LINK_RESULTS)/1_2_yosys.v -o $(PNR_LINK_RESULTS)/1_2_yosys.sdc

.PHONY: pnr-link pnr-link-synth pnr-link-gate pnr-link-layout pnr-link-eqcheck pnr-link-report

.NOTPARALLEL: pnr-link
pnr-link: pnr-link-synth pnr-link-gate pnr-link-layout pnr-link-eqcheck pnr-link-report
	@cat $(PNR_LINK_CHECKS)
	@! grep -q FAIL $(PNR_LINK_CHECKS)

pnr-link-synth: SYNTH_EXTRA_ARGS = -stages $(PNR_LINK_DIR)/synth/stages -same_polarity 1
pnr-link-synth:
	@$(synth_check_kit)
	@rm -rf $(PNR_LINK_DIR)/synth
	@mkdir -p $(PNR_LINK_DIR)/synth
	@echo "synthesis: kz_link, log in $(PNR_LINK_DIR)/synth/synth.log"
	@$(call synth_run,kz_link,$(KZ_ROOT)/syn/kz_link.sdc,$(PNR_LINK_DIR)/synth) \
	  || (tail -n 40 $(PNR_LINK_DIR)/synth/synth.log; exit 1)

pnr-link-layout:
	@rm -rf $(PNR_LINK_FLOW_DIR)
	@mkdir -p $(PNR_LINK_RESULTS)
	cp -p $(PNR_LINK_DIR)/synth/netlist.v $(PNR_LINK_RESULTS)/1_2_yosys.v
	cp -p $(KZ_ROOT)/syn/kz_link.sdc $(PNR_LINK_RESULTS)/1_2_yosys.sdc
	@echo "layout: log in $(PNR_LINK_DIR)/flow.log"
	@start=$$(date +%s); \
	($(pnr_link_flow) finish) > $(PNR_LINK_DIR)/flow.log 2>&1; status=$$?; \
	echo "layout: exit $$status after $$(( $$(date +%s) - start )) s" | tee $(PNR_LINK_DIR)/flow_time.txt; \
	test $$status -eq 0 || (tail -n 40 $(PNR_LINK_DIR)/flow.log; exit 1)

# Gate-level runs of the synthesized link layer, renamed to kz_link_netlist: reset
# from unknown state, and one link test with end A as the netlist and end B as the RTL
PNR_LINK_GATE_NETLIST = $(PNR_LINK_DIR)/gate/kz_link_netlist.v
PNR_LINK_GATE_TEST ?= smoke

# $(call pnr_link_gate_run,NAME,FILELIST,TOP,SEED,ARGS)
pnr_link_gate_run = mkdir -p $(PNR_LINK_DIR)/gate/$(1) && cd $(PNR_LINK_DIR)/gate/$(1) && \
  if KZ_GATE_NETLIST=$(PNR_LINK_GATE_NETLIST) $(call sim_run,$(2),$(3),$(4),$(PNR_GATE_SIM) $(5),sim.log) \
     && grep -q "TEST PASSED" sim.log; then echo "PASS gate_$(1)"; else echo "FAIL gate_$(1)"; fi \
  > $(PNR_LINK_DIR)/gate_$(1).result

pnr-link-gate:
	@rm -rf $(PNR_LINK_DIR)/gate $(PNR_LINK_DIR)/gate_*.result
	@mkdir -p $(PNR_LINK_DIR)/gate
	@sed '0,/^module kz_link(/s//module kz_link_netlist(/' $(PNR_LINK_DIR)/synth/netlist.v > $(PNR_LINK_GATE_NETLIST)
	@grep -q '^module kz_link_netlist(' $(PNR_LINK_GATE_NETLIST) || (echo "gate: no module kz_link in the netlist"; exit 1)
	@echo "gate: reset from unknown state, log in $(PNR_LINK_DIR)/gate/reset/sim.log"
	@$(call pnr_link_gate_run,reset,$(KZ_ROOT)/dv/gate/link_reset.f,tb_gate_link_reset,1,)
	@cat $(PNR_LINK_DIR)/gate_reset.result
	@echo "gate: link_$(PNR_LINK_GATE_TEST), end A as netlist, log in $(PNR_LINK_DIR)/gate/link/sim.log"
	@$(call pnr_link_gate_run,link,$(KZ_ROOT)/dv/gate/link.f,tb_link,$(LINK_SEED_$(PNR_LINK_GATE_TEST)),\
	  +test=link_$(PNR_LINK_GATE_TEST) $(LINK_ARGS_$(PNR_LINK_GATE_TEST)))
	@cat $(PNR_LINK_DIR)/gate_link.result

# Equivalence of the routed link layer to the RTL, the buffer macros compared at their pins
PNR_LINK_EQ_DIR = $(PNR_LINK_DIR)/eqcheck
PNR_LINK_EQ_LIBS = $(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(strip $(foreach lib,$(SYNTH_LINK_LIBS),'$(lib)')))

pnr-link-eqcheck:
	@rm -rf $(PNR_LINK_EQ_DIR) $(PNR_LINK_DIR)/eqcheck.result
	@mkdir -p $(PNR_LINK_EQ_DIR)/in
	@cd $(PNR_LINK_EQ_DIR) && $(GATESYN) ref --top kz_link $(addprefix --lib ,$(SYNTH_LINK_LIBS)) \
	  $(addprefix -D ,$(SYNTH_DEFINES)) --findings in/ref.findings -o in/ref.v -f $(LINK_F) > ref.log 2>&1 \
	  || (tail -n 20 ref.log; exit 1)
	@cp $(PNR_LINK_RESULTS)/6_final.v $(PNR_LINK_EQ_DIR)/in/net.v
	@cp -r $(PNR_LINK_DIR)/synth/stages $(PNR_LINK_EQ_DIR)/in/stages
	@( echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: 'kz_link'"; \
	   echo "verilog_design2_top: 'kz_link'"; \
	   echo "liberty_files: [$(PNR_LINK_EQ_LIBS)]"; \
	   echo "mode: replace"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: 2"; \
	   echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
	   echo "budget_rss_gb: $(PNR_EQ_MEMORY)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eqcheck.log'" ) > $(PNR_LINK_EQ_DIR)/job.yaml
	@echo "eqcheck: routed link layer against the RTL, log in $(PNR_LINK_EQ_DIR)/eqcheck.out"
	@cd $(PNR_LINK_EQ_DIR) && start=$$(date +%s); $(EQCHECK) --config job.yaml > eqcheck.out 2>&1; status=$$?; \
	  if [ $$status -eq 0 ]; then echo "PASS eqcheck"; else echo "FAIL eqcheck: exit $$status"; fi \
	  > $(PNR_LINK_DIR)/eqcheck.result; \
	  echo "eqcheck: exit $$status after $$(( $$(date +%s) - start )) s"
	@cat $(PNR_LINK_DIR)/eqcheck.result

pnr-link-report:
	python3 $(KZ_ROOT)/syn/pnr_report.py $(PNR_LINK_FLOW_DIR) --design kz_link \
	  --time $(PNR_LINK_DIR)/flow_time.txt -o $(PNR_LINK_DIR)/report.txt

.DEFAULT_GOAL := $(pnr_saved_goal)
