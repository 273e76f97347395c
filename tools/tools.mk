# Team tool commands, included by the Makefile

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# $(call sim_run,FILELIST,TOP,SEED,ARGS,LOG)
sim_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) --timescale 1ns/1ps $(4) > $(5) 2>&1

# $(call elab_lint,TOP,FILELIST,DEFINES,LOG)
elab_lint = $(GATESYN) lint --top $(1) --rules chip --no-latches -f $(2) $(3) > $(4) 2>&1

SIM_NAME := poppy

# Network testbench runs and synthesis
include $(KZ_ROOT)/tools/sim.mk
include $(KZ_ROOT)/tools/synth.mk
