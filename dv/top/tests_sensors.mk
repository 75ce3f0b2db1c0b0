# Sensor and memory upset tests of the top level. This file is read before dv/top/unit.mk, so
# it names its own builds and folders.
include sw/sw.mk

SENSORS_BUILDS := large small
SENSORS_DIR := $(BUILD_DIR)/top

# $(call top_seed_test,NAME,BUILD,PROGRAM,SCENARIO,SEED,ARGS)
define top_seed_test
TESTS += top_$(1)_$(2)
test-top_$(1)_$(2): $(SW_DIR)/$(3)/$(3).hex
	$$(call sim_run,dv/top/tb_$(2).f,tb_dcls_top,$(5),+prog=$$< +test=$(4) $(6),$(SENSORS_DIR)/$(1)_$(2))
endef

# Use case 4 on random faults: every SPI channel and every tracker receiver, three seeds a build
UC4_SEEDS := 1 2 3
$(foreach b,$(SENSORS_BUILDS),$(foreach s,$(UC4_SEEDS),$(eval $(call top_seed_test,uc4_random_s$(s),$(b),idle,uc4_random,$(s),+ticks=48 +max_cycles=700000))))
