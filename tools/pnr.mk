# Place and route with laypnr under OpenROAD-flow-scripts, equivalence with eqcheck,
# and gate-level runs in Poppy, for each block of PNR_BLOCKS

pnr_saved_goal := $(.DEFAULT_GOAL)

PNR_CORES ?= 6
PNR_GATE_SIM = -nospecify --threads 2
PNR_EQ_BUDGET ?= 4200
PNR_EQ_MEMORY ?= 10

# Blocks
# A block needs its top module, target name and layout settings, and its gate-level
# runs below. Synthesis and the eqcheck reference read the top's file list and
# libraries from synth.mk, and the constraints are syn/TOP.sdc. Outputs go to
# BUILD_DIR/pnr for make pnr and BUILD_DIR/pnr_link for make pnr-link.
PNR_BLOCKS = router link

PNR_TOP_router = kz_router
PNR_TARGET_router = pnr
PNR_CONFIG_router = $(KZ_ROOT)/syn/asap7/config.mk

PNR_TOP_link = kz_link
PNR_TARGET_link = pnr-link
PNR_CONFIG_link = $(KZ_ROOT)/syn/asap7/link/config.mk

# Gate-level runs of the router: reset from unknown state, and one network test with
# node PNR_GATE_NODE as the netlist. Seed 3 fails the Y+ link of node 14, so the
# netlist routes around the fault by its tables.
PNR_GATE_NODE ?= 14
PNR_GATE_SEED ?= 3
PNR_GATE_ARGS ?= +test=uniform +load=300 +cycles=2000 +fail_links=1

PNR_GATE_RUNS_router = reset network
PNR_GATE_NOTE_router_reset = reset from unknown state
PNR_GATE_LIST_router_reset = $(KZ_ROOT)/dv/gate/reset.f
PNR_GATE_TOP_router_reset = tb_gate_reset
PNR_GATE_SEED_router_reset = 1
PNR_GATE_NOTE_router_network = network test, node $(PNR_GATE_NODE) as netlist
PNR_GATE_LIST_router_network = $(KZ_ROOT)/dv/gate/network.f
PNR_GATE_TOP_router_network = tb_network
PNR_GATE_SEED_router_network = $(PNR_GATE_SEED)
PNR_GATE_ARGS_router_network = +define+KZ_TB_KZ=1 +define+KZ_TB_GATE_NODE=$(PNR_GATE_NODE) $(PNR_GATE_ARGS)

# Gate-level runs of the link layer: reset from unknown state, and one link test
# with end A as the netlist and end B as the RTL
PNR_LINK_GATE_TEST ?= smoke

PNR_GATE_RUNS_link = reset link
PNR_GATE_NOTE_link_reset = reset from unknown state
PNR_GATE_LIST_link_reset = $(KZ_ROOT)/dv/gate/link_reset.f
PNR_GATE_TOP_link_reset = tb_gate_link_reset
PNR_GATE_SEED_link_reset = 1
PNR_GATE_NOTE_link_link = link_$(PNR_LINK_GATE_TEST), end A as netlist
PNR_GATE_LIST_link_link = $(KZ_ROOT)/dv/gate/link.f
PNR_GATE_TOP_link_link = tb_link
PNR_GATE_SEED_link_link = $(LINK_SEED_$(PNR_LINK_GATE_TEST))
PNR_GATE_ARGS_link_link = +test=link_$(PNR_LINK_GATE_TEST) $(LINK_ARGS_$(PNR_LINK_GATE_TEST))

# Reads past the end of a FIFO of ten entries are x in the router's reference and
# any value in its netlist, so its job takes an x of the reference as a don't-care.
# The link layer's proof holds without it.
PNR_EQ_GOLDEN_X_router = dont_care

# Folders and files of the block in PNR_BLOCK, which each rule sets for its recipe
pnr_top = $(PNR_TOP_$(PNR_BLOCK))
pnr_dir = $(BUILD_DIR)/$(subst -,_,$(PNR_TARGET_$(PNR_BLOCK)))
pnr_sdc = $(KZ_ROOT)/syn/$(pnr_top).sdc
pnr_flow_dir = $(pnr_dir)/flow
pnr_results = $(pnr_flow_dir)/results/asap7/$(pnr_top)/base
pnr_gate_netlist = $(pnr_dir)/gate/$(pnr_top)_netlist.v
pnr_eq_dir = $(pnr_dir)/eqcheck
pnr_checks = $(addprefix $(pnr_dir)/,$(addsuffix .result,$(addprefix gate_,$(PNR_GATE_RUNS_$(PNR_BLOCK)))) eqcheck.result)

# The flow runs laypnr in place of openroad. The netlist is copied in as 1_2_yosys.v
# and both synthesis results are named with -o, or each make call would synthesize again.
pnr_flow = cd $(pnr_flow_dir) && $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG_$(PNR_BLOCK)) KZ_PNR_DIR=$(pnr_dir) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  -o $(pnr_results)/1_2_yosys.v -o $(pnr_results)/1_2_yosys.sdc

# Every check runs before the verdict
define pnr_verdict_recipe
@cat $(pnr_checks)
@! grep -q FAIL $(pnr_checks)
endef

# Synthesis as in make synth, with the inner stages for the equivalence check and
# no register that stores the complement of its source
define pnr_synth_recipe
@$(synth_check_kit)
@rm -rf $(pnr_dir)/synth
@mkdir -p $(pnr_dir)/synth
@echo "synthesis: $(pnr_top), log in $(pnr_dir)/synth/synth.log"
@$(call synth_run,$(pnr_top),$(pnr_sdc),$(pnr_dir)/synth) \
  || (tail -n 40 $(pnr_dir)/synth/synth.log; exit 1)
endef

define pnr_layout_recipe
@rm -rf $(pnr_flow_dir)
@mkdir -p $(pnr_results)
cp -p $(pnr_dir)/synth/netlist.v $(pnr_results)/1_2_yosys.v
cp -p $(pnr_sdc) $(pnr_results)/1_2_yosys.sdc
@echo "layout: log in $(pnr_dir)/flow.log"
@start=$$(date +%s); \
($(pnr_flow) finish) > $(pnr_dir)/flow.log 2>&1; status=$$?; \
echo "layout: exit $$status after $$(( $$(date +%s) - start )) s" | tee $(pnr_dir)/flow_time.txt; \
test $$status -eq 0 || (tail -n 40 $(pnr_dir)/flow.log; exit 1)
endef

# Gate-level runs read the synthesized netlist with its module renamed, so that it
# can sit beside the RTL. Each run writes PASS or FAIL to gate_RUN.result.
# $(call pnr_gate_run,RUN)
pnr_gate_run = mkdir -p $(pnr_dir)/gate/$(1) && cd $(pnr_dir)/gate/$(1) && \
  if KZ_GATE_NETLIST=$(pnr_gate_netlist) $(call sim_run,$(PNR_GATE_LIST_$(PNR_BLOCK)_$(1)),$(PNR_GATE_TOP_$(PNR_BLOCK)_$(1)),$(PNR_GATE_SEED_$(PNR_BLOCK)_$(1)),$(PNR_GATE_SIM) $(PNR_GATE_ARGS_$(PNR_BLOCK)_$(1)),sim.log) \
     && grep -q "TEST PASSED" sim.log; then echo "PASS gate_$(1)"; else echo "FAIL gate_$(1)"; fi \
  > $(pnr_dir)/gate_$(1).result

define pnr_gate_step
@echo "gate: $(PNR_GATE_NOTE_$(PNR_BLOCK)_$(1)), log in $(pnr_dir)/gate/$(1)/sim.log"
@$(call pnr_gate_run,$(1))
@cat $(pnr_dir)/gate_$(1).result

endef

define pnr_gate_recipe
@rm -rf $(pnr_dir)/gate $(pnr_dir)/gate_*.result
@mkdir -p $(pnr_dir)/gate
@sed '0,/^module $(pnr_top)(/s//module $(pnr_top)_netlist(/' $(pnr_dir)/synth/netlist.v > $(pnr_gate_netlist)
@grep -q '^module $(pnr_top)_netlist(' $(pnr_gate_netlist) || (echo "gate: no module $(pnr_top) in the netlist"; exit 1)
$(foreach run,$(PNR_GATE_RUNS_$(PNR_BLOCK)),$(call pnr_gate_step,$(run)))
endef

# Equivalence of the routed netlist to the RTL, with the macros compared at their pins.
# eqcheck refuses inputs in its working folder, so they are copied one folder below.
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_comma := ,
pnr_eq_libs = $(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(strip $(foreach lib,$(call synth_libs,$(pnr_top)),'$(lib)')))

define pnr_eqcheck_recipe
@rm -rf $(pnr_eq_dir) $(pnr_dir)/eqcheck.result
@mkdir -p $(pnr_eq_dir)/in
@cd $(pnr_eq_dir) && $(GATESYN) ref --top $(pnr_top) $(addprefix --lib ,$(call synth_libs,$(pnr_top))) \
  $(addprefix -D ,$(SYNTH_DEFINES)) --findings in/ref.findings -o in/ref.v -f $(call synth_filelist,$(pnr_top)) > ref.log 2>&1 \
  || (tail -n 20 ref.log; exit 1)
@cp $(pnr_results)/6_final.v $(pnr_eq_dir)/in/net.v
@cp -r $(pnr_dir)/synth/stages $(pnr_eq_dir)/in/stages
@( echo "input_paths:"; \
   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
   echo "verilog_design1_top: '$(pnr_top)'"; \
   echo "verilog_design2_top: '$(pnr_top)'"; \
   echo "liberty_files: [$(pnr_eq_libs)]"; \
   echo "mode: replace"; \
   $(if $(PNR_EQ_GOLDEN_X_$(PNR_BLOCK)),echo "golden_x: $(PNR_EQ_GOLDEN_X_$(PNR_BLOCK))";) \
   echo "coarse_cells: true"; \
   echo "clock: ['clk_i']"; \
   echo "hints: ['in/stages']"; \
   echo "threads: 2"; \
   echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
   echo "budget_rss_gb: $(PNR_EQ_MEMORY)"; \
   echo "report_json: 'report.json'"; \
   echo "log_file: 'eqcheck.log'" ) > $(pnr_eq_dir)/job.yaml
@echo "eqcheck: routed netlist of $(pnr_top) against the RTL, log in $(pnr_eq_dir)/eqcheck.out"
@cd $(pnr_eq_dir) && start=$$(date +%s); $(EQCHECK) --config job.yaml > eqcheck.out 2>&1; status=$$?; \
  if [ $$status -eq 0 ]; then echo "PASS eqcheck"; else echo "FAIL eqcheck: exit $$status"; fi \
  > $(pnr_dir)/eqcheck.result; \
  echo "eqcheck: exit $$status after $$(( $$(date +%s) - start )) s"
@cat $(pnr_dir)/eqcheck.result
endef

define pnr_report_recipe
python3 $(KZ_ROOT)/syn/pnr_report.py $(pnr_flow_dir) --design $(pnr_top) \
  --time $(pnr_dir)/flow_time.txt -o $(pnr_dir)/report.txt
endef

# Rules of one block: TARGET runs TARGET-synth, -gate, -layout, -eqcheck and -report
# in that order, because each step needs the one before.
# $(call pnr_rules,BLOCK,TARGET)
define pnr_rules
.PHONY: $(2) $(2)-synth $(2)-gate $(2)-layout $(2)-eqcheck $(2)-report
$(2) $(2)-synth $(2)-gate $(2)-layout $(2)-eqcheck $(2)-report: PNR_BLOCK := $(1)
$(2)-synth: SYNTH_EXTRA_ARGS = -stages $$(pnr_dir)/synth/stages -same_polarity 1

.NOTPARALLEL: $(2)
$(2): $(2)-synth $(2)-gate $(2)-layout $(2)-eqcheck $(2)-report
	$$(pnr_verdict_recipe)

$(2)-synth:
	$$(pnr_synth_recipe)

$(2)-gate:
	$$(pnr_gate_recipe)

$(2)-layout:
	$$(pnr_layout_recipe)

$(2)-eqcheck:
	$$(pnr_eqcheck_recipe)

$(2)-report:
	$$(pnr_report_recipe)
endef

$(foreach block,$(PNR_BLOCKS),$(eval $(call pnr_rules,$(block),$(PNR_TARGET_$(block)))))

.DEFAULT_GOAL := $(pnr_saved_goal)
