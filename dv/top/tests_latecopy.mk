# A verified-copy upset late in a commit cycle that the checkpoint takes with the commit, during
# the short control law, checked against the fault-free streams of the hardrec tests: a data
# bit of x2 (latecopy) or one of its check bits (latecopy_check)
LATECOPY_GOLDEN_large := $(BUILD_DIR)/top/uc2_large
LATECOPY_GOLDEN_small := $(BUILD_DIR)/top/hardrec_small

$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,latecopy,$(b),control_short,latecopy,+stream_in=$(LATECOPY_GOLDEN_$(b))/golden_wheel.txt +ahb_in=$(LATECOPY_GOLDEN_$(b))/golden_ahb.txt +max_cycles=300000)))
$(foreach b,$(TOP_BUILDS),$(eval test-top_latecopy_$(b): $(LATECOPY_GOLDEN_$(b))/golden_wheel.txt))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,latecopy_check,$(b),control_short,latecopy_check,+stream_in=$(LATECOPY_GOLDEN_$(b))/golden_wheel.txt +ahb_in=$(LATECOPY_GOLDEN_$(b))/golden_ahb.txt +max_cycles=300000)))
$(foreach b,$(TOP_BUILDS),$(eval test-top_latecopy_check_$(b): $(LATECOPY_GOLDEN_$(b))/golden_wheel.txt))
