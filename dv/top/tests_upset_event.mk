# Upsets of the error event registers and status flags of the replay log, the TCMs and the
# recovery unit during the short control law, compared with the same fault-free streams as the
# epoch upset tests
EVUP_TESTS := replay_event_upset tcm_init_upset tcm_event_upset recovery_event_upset

$(foreach b,$(TOP_BUILDS),$(foreach t,$(EVUP_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call HARDEP_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))
