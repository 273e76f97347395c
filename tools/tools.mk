# Team tool commands, included by the Makefile

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# $(call sim_run,FILELIST,TOP,SEED,ARGS,LOG)
sim_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) --timescale 1ns/1ps $(4) > $(5) 2>&1

# $(call elab_lint,TOP,FILELIST,DEFINES,LOG)
# --portable also refuses loops and second drivers in logic that no output reads.
# With KZ_ASAP7_MACROS the table macro is a black box: its Verilog is the kit's
# simulation model, and the wrapper's own model stands for it everywhere else.
elab_lint = $(GATESYN) lint --top $(1) --rules chip --no-latches --portable -f $(2) $(3) \
  $(if $(findstring KZ_ASAP7_MACROS,$(3)),--ours $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_2048x39.v --blackbox fakeram7_2048x39) \
  > $(4) 2>&1

SIM_NAME := poppy

# $(call sim_compile,FILELIST,TOP,LOG): elaborate without running
sim_compile = $(POPPY) sim --lint-only -f $(1) --top $(2) --timescale 1ns/1ps > $(3) 2>&1

# Network testbench runs, synthesis, and layout with its checks
include $(KZ_ROOT)/tools/sim.mk
include $(KZ_ROOT)/tools/synth.mk
include $(KZ_ROOT)/tools/pnr.mk
