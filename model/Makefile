# Murphi models of the recovery protocol, checked with rumur
BUILD_DIR ?= ../build/model
RUMUR     ?= rumur
CC        ?= gcc
MODELS    := dcls_msg dcls_cycle

.PHONY: all $(MODELS)

all: $(MODELS)

$(MODELS): %: $(BUILD_DIR)/%
	@echo "checking $@"
	@$(BUILD_DIR)/$@ > $(BUILD_DIR)/$@.log 2>&1; \
	  tail -n 4 $(BUILD_DIR)/$@.log; \
	  grep -q 'No error found' $(BUILD_DIR)/$@.log || { echo "FAILED: $@, trace in $(BUILD_DIR)/$@.log"; exit 1; }

$(BUILD_DIR)/%: %.m
	@mkdir -p $(BUILD_DIR)
	$(RUMUR) --deadlock-detection stuck --output $@.c $<
	$(CC) -std=gnu11 -O2 -mcx16 -o $@ $@.c -lpthread
