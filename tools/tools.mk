# Team tool commands, included by the Makefile

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# $(call sim_run,FILELIST,TOP,SEED,ARGS,LOG)
sim_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) --timescale 1ns/1ps $(4) > $(5) 2>&1

# $(call elab_lint,TOP,FILELIST,DEFINES,LOG)
# --portable also refuses loops and second drivers in logic that no output reads.
# With KZ_ASAP7_MACROS the macros (the router's table, the link layer's and the
# all-reduce engine's buffers)
# are black boxes: their Verilog is a simulation model, and the wrapper's own
# model stands for it everywhere else. The kit's fakeregfile_32x46.v does not
# parse, so the register files are declared by the team's models in dv/gate.
ELAB_MACRO_MODELS = $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_2048x39.v \
  $(KZ_ROOT)/dv/gate/fakeregfile_32x46.sv $(KZ_ROOT)/dv/gate/fakeregfile_128x64.sv \
  $(KZ_ROOT)/dv/gate/fakeregfile_64x64.sv
elab_lint = $(GATESYN) lint --top $(1) --rules chip --no-latches --portable -f $(2) $(3) \
  $(if $(findstring KZ_ASAP7_MACROS,$(3)),$(foreach model,$(ELAB_MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))) \
  > $(4) 2>&1

SIM_NAME := poppy

# $(call sim_compile,FILELIST,TOP,LOG): elaborate without running
sim_compile = $(POPPY) sim --lint-only -f $(1) --top $(2) --timescale 1ns/1ps > $(3) 2>&1

# Network testbench runs, synthesis, and layout with its checks
include $(KZ_ROOT)/tools/sim.mk
include $(KZ_ROOT)/tools/synth.mk
include $(KZ_ROOT)/tools/pnr.mk
