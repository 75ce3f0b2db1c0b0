# Triplication reports. One copy of a triplicated register of each unit is flipped for a cycle,
# or held for 300 cycles, during the short control law. The counts, the stuck bits and their
# error event are checked against the model, the streams against the same fault-free runs as
# the epoch upset tests, and in the large build the torquer gate pulses as well.
TMR_TESTS := tmr_transient tmr_stuck
TMR_ARGS = $(call HARDEP_ARGS,$(1)) $(if $(filter large,$(1)),+pwm_in=$(HARDEP_GOLDEN_large)/golden_pwm.txt)

$(foreach b,$(TOP_BUILDS),$(foreach t,$(TMR_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call TMR_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))
