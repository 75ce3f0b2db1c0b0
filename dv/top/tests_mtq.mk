# Torquer PWM at the pins: four releases of PWM settings, limits and duties, each read back by the
# program and measured at the gates against a model fed with the committed stores, then safe mode
# during a high-side pulse. The small build has no torquer: its offsets fault and the gates stay low.
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,mtq_pwm,$(b),mtq_pwm,mtq_pwm,+max_cycles=400000)))
