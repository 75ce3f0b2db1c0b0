# Bounded proofs of the epoch unit at reduced size
BUILD_DIR ?= ../../build/epoch/formal
SBY       ?= sby
PROOFS    := epoch sb dr01

.PHONY: formal $(addprefix formal-,$(PROOFS))

formal: $(addprefix formal-,$(PROOFS))

# sby exits non-zero on a failed, unfinished or timed-out proof
$(addprefix formal-,$(PROOFS)): formal-%:
	@mkdir -p $(BUILD_DIR)
	$(SBY) -f -d $(BUILD_DIR)/$* $*.sby
