# DR-07 and clearing proofs of a reduced-size TCM
BUILD_DIR ?= ../../build/tcm/formal
SBY       ?= sby

.PHONY: formal

# sby exits non-zero on a failed, unfinished or timed-out proof
formal:
	@mkdir -p $(BUILD_DIR)
	$(SBY) -f -d $(BUILD_DIR)/bmc tcm.sby bmc
