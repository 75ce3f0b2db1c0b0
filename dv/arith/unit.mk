# Functional units of the core and their residue checks

ARITH_TB_LIST := dv/arith/tb_arith.f
ARITH_UNITS   := alu shift add mul div

TESTS += $(addprefix arith_,$(ARITH_UNITS)) arith_fv_sim

$(addprefix test-arith_,$(ARITH_UNITS)): test-arith_%:
	$(call sim_run,$(ARITH_TB_LIST),tb_arith,$(SEED),+test=$*,$(BUILD_DIR)/arith/$*)

# The 8-bit proof harnesses run as SVA in simulation
test-arith_fv_sim:
	$(call sim_run,formal/residue/tb_fv.f,tb_fv,$(SEED),,$(BUILD_DIR)/arith/fv_sim)

.PHONY: formal-residue
formal-residue:
	$(MAKE) -C formal/residue formal BUILD_DIR=$(abspath $(BUILD_DIR))/arith/formal
