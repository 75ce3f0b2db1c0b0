# DR-07 and clearing proofs of a reduced-size TCM
BUILD_DIR ?= ../../build/tcm/formal
SBY       ?= sby
PROOFS    := codec tcm

.PHONY: formal $(addprefix formal-,$(PROOFS))

formal: $(addprefix formal-,$(PROOFS))

# sby exits non-zero on a failed, unfinished or timed-out proof
$(addprefix formal-,$(PROOFS)): formal-%:
	@mkdir -p $(BUILD_DIR)
	$(SBY) -f -d $(BUILD_DIR)/$* $*.sby
