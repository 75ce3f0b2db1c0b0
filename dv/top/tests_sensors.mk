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

# Use case 5: upsets in the TCMs. The scenarios find the program's sections in its symbol table.
%.syms: %.elf
	$(RV_PREFIX)nm -n $< > $@

# $(call uc5_test,NAME,BUILD,PROGRAM,ARGS)
define uc5_test
TESTS += top_$(1)_$(2)
test-top_$(1)_$(2): $(SW_DIR)/$(3)/$(3).hex $(SW_DIR)/$(3)/$(3).syms
	$$(call sim_run,dv/top/tb_$(2).f,tb_dcls_top,1,+prog=$$< +syms=$(SW_DIR)/$(3)/$(3).syms +test=$(1) $(4),$(SENSORS_DIR)/$(1)_$(2))
endef

# Single flips in both TCMs while the control law closes the loop, each rewritten within a pass
$(foreach b,$(SENSORS_BUILDS),$(eval $(call uc5_test,uc5_scrub,$(b),control_law,+plant +max_cycles=900000)))

# Single flips in both TCMs that their scrubbers rewrite in the same cycle
$(foreach b,$(SENSORS_BUILDS),$(eval $(call uc5_test,uc5_scrub_pair,$(b),idle,+max_cycles=200000)))

# An uncorrectable code word fetched again after its rollback, and again after the reboot
$(foreach b,$(SENSORS_BUILDS),$(eval $(call uc5_test,uc5_itcm_ue,$(b),control_short,+max_cycles=300000)))

# An uncorrectable data word read by a load, repaired by the start-up copy after the reboot
$(foreach b,$(SENSORS_BUILDS),$(eval $(call uc5_test,uc5_dtcm_ue,$(b),control_short,+max_cycles=400000)))
