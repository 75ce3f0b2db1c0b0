# Upsets of the registers between the verified commit and the pins during the short control law,
# on the large build against the campaign's fault-free wheel and AHB streams
PATH_TESTS := path_router path_match path_log_ptr path_log_entry path_ostage path_ahb path_dtcm \
  path_regbus

$(foreach t,$(PATH_TESTS),$(eval $(call top_test,$(t),large,control_short,$(t),$(call HARDEP_ARGS,large))))
$(foreach t,$(PATH_TESTS),$(eval test-top_$(t)_large: $(HARDEP_GOLDEN_large)/golden_wheel.txt))
