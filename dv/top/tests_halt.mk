# A core's halt flag upset between the flush and the restart of a retry or rollback, during the
# short control law, checked against the fault-free streams of the hardrec tests and the
# reference model
HALT_GOLDEN_large := $(BUILD_DIR)/top/uc2_large
HALT_GOLDEN_small := $(BUILD_DIR)/top/hardrec_small
halt_args = +stream_in=$(HALT_GOLDEN_$(1))/golden_wheel.txt +ahb_in=$(HALT_GOLDEN_$(1))/golden_ahb.txt +max_cycles=300000

# The small build has one core and no comparator, so only its retry is tested
HALT_LARGE := halt_main halt_checker halt_main_rollback halt_checker_rollback
HALT_SMALL := halt_main

$(foreach t,$(HALT_LARGE),$(eval $(call top_test,$(t),large,control_short,$(t),$(call halt_args,large))))
$(foreach t,$(HALT_SMALL),$(eval $(call top_test,$(t),small,control_short,$(t),$(call halt_args,small))))

$(foreach t,$(HALT_LARGE),$(eval test-top_$(t)_large: $(HALT_GOLDEN_large)/golden_wheel.txt))
$(foreach t,$(HALT_SMALL),$(eval test-top_$(t)_small: $(HALT_GOLDEN_small)/golden_wheel.txt))
