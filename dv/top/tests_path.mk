# Upsets of the registers between the verified commit and the pins during the short control law,
# against the fault-free wheel and AHB streams of the same build. Every path of the large build
# is also in the small one, whose registers are forced by name.
PATH_TESTS := path_router path_match path_log_ptr path_log_entry path_ostage path_ahb path_dtcm \
  path_regbus

$(foreach b,$(TOP_BUILDS),$(foreach t,$(PATH_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call HARDEP_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))
