# Murphi models of the recovery protocol, checked with rumur
BUILD_DIR ?= ../build/model
RUMUR     ?= rumur
CC        ?= gcc
THREADS   ?= 2
MODELS    := dcls_msg dcls_cycle

# without the interrupt mask the stuck divider must be caught looping between retries and entries
NOMASK_ERROR := invariant "stuck divider retried past the limit without a rollback" failed

.PHONY: all $(MODELS) dcls_msg_nomask

all: $(MODELS) dcls_msg_nomask

explored = grep -h 'states, ' $(BUILD_DIR)/$(1).log | tail -n 1 | sed 's/^[[:space:]]*//'

$(MODELS): %: $(BUILD_DIR)/%
	@$(BUILD_DIR)/$@ > $(BUILD_DIR)/$@.log 2>&1; \
	  echo "$@: $$($(call explored,$@))"; \
	  grep -q 'No error found' $(BUILD_DIR)/$@.log || { echo "FAILED: $@, trace in $(BUILD_DIR)/$@.log"; exit 1; }

dcls_msg_nomask: %: $(BUILD_DIR)/%
	@$(BUILD_DIR)/$@ > $(BUILD_DIR)/$@.log 2>&1; \
	  echo "$@: $$($(call explored,$@))"; \
	  grep -qF '$(NOMASK_ERROR)' $(BUILD_DIR)/$@.log || { echo "FAILED: $@ did not find the loop, see $(BUILD_DIR)/$@.log"; exit 1; }; \
	  echo "$@: loop found as expected, trace in $(BUILD_DIR)/$@.log"

$(BUILD_DIR)/dcls_msg_nomask.m: dcls_msg.m
	@mkdir -p $(BUILD_DIR)
	sed 's/^\(  IrqMask: *\)true;/\1false;/' $< > $@
	grep -q '^  IrqMask: *false;' $@

$(BUILD_DIR)/%: %.m
	@mkdir -p $(BUILD_DIR)
	$(RUMUR) --threads $(THREADS) --deadlock-detection stuck --output $@.c $<
	$(CC) -std=gnu11 -O2 -mcx16 -o $@ $@.c -lpthread

$(BUILD_DIR)/dcls_msg_nomask: $(BUILD_DIR)/dcls_msg_nomask.m
	$(RUMUR) --threads $(THREADS) --deadlock-detection stuck --output $@.c $<
	$(CC) -std=gnu11 -O2 -mcx16 -o $@ $@.c -lpthread
