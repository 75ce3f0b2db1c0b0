# Epochs and commits around the wfi sleep between control steps
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,sleep_epochs,$(b),control_short,sleep_epochs,+max_cycles=300000)))
