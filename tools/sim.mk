# Network testbench simulator commands

# $(call net_sim_run,FILELIST,TOP,SEED,ARGS,LOG): compile and run in one step
net_sim_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) --timescale 1ns/1ps $(4) > $(5) 2>&1

# $(call net_sim_random_init,SEED): every router starts from a random two-state value
net_sim_random_init = --two-state=random:$(1) --two-state-module kz_router
