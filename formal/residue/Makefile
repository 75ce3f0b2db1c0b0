# 8-bit residue proofs of the core's functional units
BUILD_DIR ?= ../../build/arith/formal
SBY       ?= sby
MUL_TASKS := mul_stage mul_value mul_residue mul_half
DIV_TASKS := div_clean div_flip div_part
TASKS     := alu shift add $(MUL_TASKS) $(DIV_TASKS)

.PHONY: formal formal-mul formal-div $(addprefix formal-,$(TASKS))

formal: $(addprefix formal-,$(TASKS))

formal-mul: $(addprefix formal-,$(MUL_TASKS))

formal-div: $(addprefix formal-,$(DIV_TASKS))

# sby exits non-zero on a failed, unfinished or timed-out proof (30 minutes each)
$(addprefix formal-,$(TASKS)): formal-%:
	@mkdir -p $(BUILD_DIR)
	$(SBY) -f -d $(BUILD_DIR)/$* residue.sby $*
