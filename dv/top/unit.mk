# Top-level tests on both builds: ISA programs against the reference model, the control law
# closing the loop through the sensor and actuator models and the plant, directed tests of the
# design review, and fault-injection runs checked against the recovery model
include sw/sw.mk

TOP_DIR := $(BUILD_DIR)/top
TOP_BUILDS := large small

define top_program_test
TESTS += top_$(1)_$(2)
test-top_$(1)_$(2): $(SW_DIR)/$(1)/$(1).hex
	$$(call sim_run,dv/top/tb_$(2).f,tb_dcls_top,1,+prog=$$< +max_cycles=400000,$(TOP_DIR)/$(1)_$(2))
endef
$(foreach build,$(TOP_BUILDS),$(foreach prog,$(SW_ASM_TESTS),$(eval $(call top_program_test,$(prog),$(build)))))

# $(call top_test,NAME,BUILD,PROGRAM,SCENARIO,ARGS)
define top_test
TESTS += top_$(1)_$(2)
test-top_$(1)_$(2): $(SW_DIR)/$(3)/$(3).hex
	$$(call sim_run,dv/top/tb_$(2).f,tb_dcls_top,1,+prog=$$< +test=$(4) $(5),$(TOP_DIR)/$(1)_$(2))
endef

# Slow AHB: random wait states on every transfer
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,isa_mem_ahb_wait,$(b),isa_mem,program,+ahb_wait_max=7 +max_cycles=400000)))

# Closed loop: a ten-degree slew over sixty control periods
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,control,$(b),control_law,program,+plant +max_cycles=800000)))

# Design review cases
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,poll,$(b),dr_poll,poll,+max_cycles=300000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,poll_ckpt_off,$(b),dr_poll,poll,+ckpt_off +max_cycles=300000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,irq_retry_ckpt_off,$(b),irq_retry,irq_retry,+ckpt_off +max_cycles=400000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,hready,$(b),hready_stuck,hready,+max_cycles=300000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,irq_upset,$(b),irq_count,irq_upset,+max_cycles=400000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,itcm_patch,$(b),itcm_patch,itcm_patch,+ahb_wait_min=16 +ahb_wait_max=40 +max_cycles=300000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,safe_frame,$(b),safe_frame,safe_frame,+max_cycles=300000)))

# Bus errors, host traffic, watchdog and deadline, resets
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,ahb_errors,$(b),ahb_errors,ahb_errors,+ahb_wait_max=3 +max_cycles=300000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,apb_race,$(b),apb_race,apb_race,+max_cycles=300000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,wdog,$(b),wdog_phases,wdog,+max_cycles=400000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,reset_por,$(b),traffic,reset_por,+ahb_wait_max=3 +max_cycles=400000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,reset_core,$(b),traffic,reset_core,+ahb_wait_max=3 +max_cycles=400000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,reset_ahb,$(b),traffic,reset_ahb,+ahb_wait_min=4 +ahb_wait_max=12 +max_cycles=400000)))

# Fault-free control steps with checkpointing on and off
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,overhead,$(b),control_bench,overhead,+max_cycles=400000)))

# Use case 3: stuck adder bit up to safe mode
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,uc3,$(b),control_short,uc3,+max_cycles=300000)))

# Random initial state. The simulator option comes from tools/tools.mk, and the test fails
# when that file gives none.
define top_random_init_test
TESTS += top_random_init_$(1)
test-top_random_init_$(1): $(SW_DIR)/isa_alu/isa_alu.hex
	@test -n "$$(strip $$(call sim_random_init,1,dor_dcls_top))" || \
	  { echo "FAILED: tools/tools.mk has no sim_random_init"; exit 1; }
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +test=random_init +max_cycles=400000 $$(call sim_random_init,1,dor_dcls_top),$(TOP_DIR)/random_init_$(1))
endef
$(foreach b,$(TOP_BUILDS),$(eval $(call top_random_init_test,$(b))))

# Use case 1: a run with flips must give the wheel streams of the fault-free run of the same build.
# That run is the use-case-2 one with no flips, which the upset tests compare with too
# (dv/top/tests_campaign.mk and dv/top/tests_hardrec.mk).
UC1_FLIPS ?= 6
UC1_GOLDEN_large := $(TOP_DIR)/uc2_large/golden_wheel.txt
UC1_GOLDEN_small := $(TOP_DIR)/hardrec_small/golden_wheel.txt
define top_uc1_test
# The campaign script compares with a fault-free run of its own
$(TOP_DIR)/uc1_$(1)/golden.txt: $(SW_DIR)/control_short/control_short.hex
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +test=uc1 +flips=0 +stream_out=$$@ +max_cycles=300000,$(TOP_DIR)/uc1_$(1)/golden)

TESTS += top_uc1_$(1)
test-top_uc1_$(1): $(SW_DIR)/control_short/control_short.hex $(UC1_GOLDEN_$(1))
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +test=uc1 +flips=$(UC1_FLIPS) +stream_in=$(UC1_GOLDEN_$(1)) +max_cycles=300000,$(TOP_DIR)/uc1_$(1))
endef
$(foreach b,$(TOP_BUILDS),$(eval $(call top_uc1_test,$(b))))

# The use-case-1 campaign is in dv/top/tests_campaign.mk

# Use case 4: gyro faults and bad frames against the sensor model, driven from the host
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,uc4,$(b),idle,sensors,+max_cycles=400000)))

# DR-02, second case: a lockstep mismatch right after checkpointing is switched back on
TESTS += top_ckpt_switch_large
test-top_ckpt_switch_large: $(SW_DIR)/traffic/traffic.hex
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +test=ckpt_switch +ckpt_off +ahb_wait_max=3 +max_cycles=400000,$(TOP_DIR)/ckpt_switch_large)

# DR-04: flips in the checker core only must all be retried, none rolled back
TESTS += top_checker_flips_large
test-top_checker_flips_large: $(SW_DIR)/control_short/control_short.hex $(UC1_GOLDEN_large)
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +test=uc1 +flips=6 +flip_target=1 +stream_in=$(UC1_GOLDEN_large) +max_cycles=300000,$(TOP_DIR)/checker_flips_large)
