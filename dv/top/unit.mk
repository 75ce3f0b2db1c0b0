# Top-level tests on both builds: ISA programs against the reference model, and the control
# law closing the loop through the sensor and actuator models and the plant
include sw/sw.mk

TOP_DIR := $(BUILD_DIR)/top

define top_program_test
TESTS += top_$(1)_$(2)
test-top_$(1)_$(2): $(SW_DIR)/$(1)/$(1).hex
	$$(call sim_run,dv/top/tb_$(2).f,tb_dcls_top,1,+prog=$$< +max_cycles=400000,$(TOP_DIR)/$(1)_$(2))
endef
$(foreach build,large small,$(foreach prog,$(SW_ASM_TESTS),$(eval $(call top_program_test,$(prog),$(build)))))

# Slow AHB: random wait states on every transfer
TESTS += top_isa_mem_ahb_wait_large
test-top_isa_mem_ahb_wait_large: $(SW_DIR)/isa_mem/isa_mem.hex
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,2,+prog=$< +ahb_wait_max=7,$(TOP_DIR)/isa_mem_ahb_wait_large)

# Closed loop: a ten-degree slew over sixty control periods
define top_control_test
TESTS += top_control_$(1)
test-top_control_$(1): $(SW_DIR)/control_law/control_law.hex
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +plant +max_cycles=1500000,$(TOP_DIR)/control_$(1))
endef
$(foreach build,large small,$(eval $(call top_control_test,$(build))))
