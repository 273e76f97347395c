# Model checking of the table-epoch protocol, run by hand outside CI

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

# $(call model_run,NAME): generate, compile and run $(MODEL_DIR)/NAME.m, fail on any error
define model_run
$(RUMUR) $(RUMUR_FLAGS) --output $(MODEL_DIR)/$(1).c $(MODEL_DIR)/$(1).m > $(MODEL_DIR)/$(1).gen.log 2>&1 \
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

.PHONY: model
model:
	@command -v $(RUMUR) > /dev/null 2>&1 || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@command -v $(MODEL_CC) > /dev/null 2>&1 || { echo "model: $(MODEL_CC) not found"; exit 1; }
	@command -v timeout > /dev/null 2>&1 || { echo "model: timeout not found"; exit 1; }
	@mkdir -p $(MODEL_DIR)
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
