# Upsets of the actuator's staged and applied commands, the torquer duty and the wheel
# transmitter state during the short control law, compared with the same fault-free streams as
# the epoch upset tests. The large build compares the torquer gate pulses as well.
ACTUP_TESTS := applied_upset staged_upset wheeltx_count_upset wheeltx_data_upset
ACTUP_ARGS = $(call HARDEP_ARGS,$(1)) $(if $(filter large,$(1)),+pwm_in=$(HARDEP_GOLDEN_large)/golden_pwm.txt)

$(foreach b,$(TOP_BUILDS),$(foreach t,$(ACTUP_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call ACTUP_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))
