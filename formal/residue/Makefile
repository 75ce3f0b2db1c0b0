# 8-bit residue proofs of the core's functional units
BUILD_DIR ?= ../../build/arith/formal
SBY       ?= sby
TASKS     := alu shift add mul div

.PHONY: formal $(addprefix formal-,$(TASKS))

formal: $(addprefix formal-,$(TASKS))

# sby exits non-zero on a failed, unfinished or timed-out proof (30 minutes each)
$(addprefix formal-,$(TASKS)): formal-%:
	@mkdir -p $(BUILD_DIR)
	$(SBY) -f -d $(BUILD_DIR)/$* residue.sby $*
