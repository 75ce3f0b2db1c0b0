# Bounded proofs of the epoch unit at reduced size
BUILD_DIR ?= ../../build/epoch/formal
SBY       ?= sby
PROOFS    := epoch_ctrl epoch_log sb dr01

.PHONY: formal $(addprefix formal-,$(PROOFS))

formal: $(addprefix formal-,$(PROOFS))

# sby exits non-zero on a failed, unfinished or timed-out proof
formal-sb formal-dr01: formal-%:
	@mkdir -p $(BUILD_DIR)
	$(SBY) -f -d $(BUILD_DIR)/$* $*.sby

formal-epoch_ctrl formal-epoch_log: formal-epoch_%:
	@mkdir -p $(BUILD_DIR)
	$(SBY) -f -d $(BUILD_DIR)/epoch_$* epoch.sby $*
