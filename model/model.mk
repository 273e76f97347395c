# Model checking of the table-epoch and link protocols, run by hand outside CI

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT ?= 300
MODEL_DIR := $(BUILD_DIR)/model
MODEL_SRC := $(KZ_ROOT)/model
RUMUR_FLAGS := --deadlock-detection stuck --pack-state off

# Message model sizes: name:packets:faults:stray retires:any read order
MODEL_MESSAGE_RUNS := \
  two_trees:3:0:0:true \
  stray_retire:2:0:1:true \
  one_fault:2:1:0:false \
  two_faults:1:2:0:false

# Link replay model sizes: name:credits:sequence space:NAK limit:drops and resets:forward depth:back depth:liveness
LINK_REPLAY_RUNS := \
  replay_w2:2:4:1:1:1:1:true \
  replay_w2_pipelined:2:4:1:1:2:1:false \
  replay_w3:3:8:1:0:1:1:false

# Link config model sizes: name:set latency:flag count:lost sets:skew limit
LINK_CONFIG_RUNS := \
  config_l1_n2:1:2:1:1 \
  config_l2_n4:2:4:2:1 \
  config_l2_n6:2:6:1:3 \
  config_l3_n8:3:8:1:4

# The link models share the machine with other jobs, so their verifiers run two threads
LINK_RUMUR_FLAGS := --threads 2

# $(call model_run,NAME[,FLAGS]): generate, compile and run $(MODEL_DIR)/NAME.m, fail on any error
define model_run
$(RUMUR) $(RUMUR_FLAGS) $(2) --output $(MODEL_DIR)/$(1).c $(MODEL_DIR)/$(1).m > $(MODEL_DIR)/$(1).gen.log 2>&1 \
  || { cat $(MODEL_DIR)/$(1).gen.log; echo "model $(1): rumur failed"; exit 1; }; \
$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$(1) $(MODEL_DIR)/$(1).c -lpthread > $(MODEL_DIR)/$(1).cc.log 2>&1 \
  || { cat $(MODEL_DIR)/$(1).cc.log; echo "model $(1): compile failed"; exit 1; }; \
start=$$(date +%s); \
timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).log 2>&1; rc=$$?; \
end=$$(date +%s); \
if [ $$rc -eq 124 ]; then echo "model $(1): did not finish in $(MODEL_TIMEOUT) s"; exit 1; fi; \
if [ $$rc -ne 0 ] || ! grep -q "No error found" $(MODEL_DIR)/$(1).log; then \
  sed -n '/error trace/,/End of the error trace/p' $(MODEL_DIR)/$(1).log | head -400; \
  grep -a "failed\|violated\|deadlock" $(MODEL_DIR)/$(1).log; \
  echo "model $(1): error found (exit $$rc), see $(MODEL_DIR)/$(1).log"; exit 1; \
fi; \
echo "model $(1): $$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(MODEL_DIR)/$(1).log) states, no error, $$((end - start)) s"
endef

.PHONY: model model-link model-tools
model: model-tools
	@for run in $(MODEL_MESSAGE_RUNS); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  sed -e "s/^  NumPackets: .*;/  NumPackets: $$2;/" \
	      -e "s/^  FaultBudget: .*;/  FaultBudget: $$3;/" \
	      -e "s/^  StrayBudget: .*;/  StrayBudget: $$4;/" \
	      -e "s/^  AnyReadOrder: .*;/  AnyReadOrder: $$5;/" \
	      $(MODEL_SRC)/epoch_messages.m > $(MODEL_DIR)/messages_$$1.m; \
	  grep -q "^  NumPackets: $$2;" $(MODEL_DIR)/messages_$$1.m \
	    && grep -q "^  FaultBudget: $$3;" $(MODEL_DIR)/messages_$$1.m \
	    && grep -q "^  StrayBudget: $$4;" $(MODEL_DIR)/messages_$$1.m \
	    && grep -q "^  AnyReadOrder: $$5;" $(MODEL_DIR)/messages_$$1.m \
	    || { echo "model: cannot size messages_$$1"; exit 1; }; \
	  $(call model_run,messages_$$1); \
	done
	@cp $(MODEL_SRC)/epoch_pipeline.m $(MODEL_DIR)/pipeline.m
	@$(call model_run,pipeline)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) model-link

model-tools:
	@command -v $(RUMUR) > /dev/null 2>&1 || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@command -v $(MODEL_CC) > /dev/null 2>&1 || { echo "model: $(MODEL_CC) not found"; exit 1; }
	@command -v timeout > /dev/null 2>&1 || { echo "model: timeout not found"; exit 1; }
	@mkdir -p $(MODEL_DIR)

model-link: model-tools
	@for run in $(LINK_REPLAY_RUNS); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  sed -e "s/^  Credits: .*;/  Credits: $$2;/" \
	      -e "s/^  SeqSpace: .*;/  SeqSpace: $$3;/" \
	      -e "s/^  NakMax: .*;/  NakMax: $$4;/" \
	      -e "s/^  DropBudget: .*;/  DropBudget: $$5;/" \
	      -e "s/^  ForwardDepth: .*;/  ForwardDepth: $$6;/" \
	      -e "s/^  BackDepth: .*;/  BackDepth: $$7;/" \
	      -e "s/^  CheckLiveness: .*;/  CheckLiveness: $$8;/" \
	      $(MODEL_SRC)/link_replay.m > $(MODEL_DIR)/link_$$1.m; \
	  grep -q "^  Credits: $$2;" $(MODEL_DIR)/link_$$1.m \
	    && grep -q "^  SeqSpace: $$3;" $(MODEL_DIR)/link_$$1.m \
	    && grep -q "^  NakMax: $$4;" $(MODEL_DIR)/link_$$1.m \
	    && grep -q "^  DropBudget: $$5;" $(MODEL_DIR)/link_$$1.m \
	    && grep -q "^  ForwardDepth: $$6;" $(MODEL_DIR)/link_$$1.m \
	    && grep -q "^  BackDepth: $$7;" $(MODEL_DIR)/link_$$1.m \
	    && grep -q "^  CheckLiveness: $$8;" $(MODEL_DIR)/link_$$1.m \
	    || { echo "model: cannot size link_$$1"; exit 1; }; \
	  $(call model_run,link_$$1,$(LINK_RUMUR_FLAGS)); \
	done
	@for run in $(LINK_CONFIG_RUNS); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  sed -e "s/^  Latency: .*;/  Latency: $$2;/" \
	      -e "s/^  FlagCount: .*;/  FlagCount: $$3;/" \
	      -e "s/^  LossBudget: .*;/  LossBudget: $$4;/" \
	      -e "s/^  SkewLimit: .*;/  SkewLimit: $$5;/" \
	      $(MODEL_SRC)/link_config.m > $(MODEL_DIR)/link_$$1.m; \
	  grep -q "^  Latency: $$2;" $(MODEL_DIR)/link_$$1.m \
	    && grep -q "^  FlagCount: $$3;" $(MODEL_DIR)/link_$$1.m \
	    && grep -q "^  LossBudget: $$4;" $(MODEL_DIR)/link_$$1.m \
	    && grep -q "^  SkewLimit: $$5;" $(MODEL_DIR)/link_$$1.m \
	    || { echo "model: cannot size link_$$1"; exit 1; }; \
	  $(call model_run,link_$$1,$(LINK_RUMUR_FLAGS)); \
	done
