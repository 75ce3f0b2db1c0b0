# Actuator unit tests, large build and small build
ACT_TESTS       := limits access queue safe pwm check reset upset tmr resend report_upset regs
ACT_SMALL_TESTS := limits safe pwm check upset tmr resend report_upset regs

TESTS += $(addprefix act_,$(ACT_TESTS)) $(addprefix act_small_,$(ACT_SMALL_TESTS))

$(addprefix test-act_,$(ACT_TESTS)): test-act_%:
	$(call sim_run,dv/actuator/tb_actuator.f,tb_actuator,1,+test=$*,$(BUILD_DIR)/actuator/$*)

$(addprefix test-act_small_,$(ACT_SMALL_TESTS)): test-act_small_%:
	$(call sim_run,dv/actuator/tb_actuator_small.f,tb_actuator,1,+test=$*,$(BUILD_DIR)/actuator/small_$*)

.PHONY: $(addprefix test-act_,$(ACT_TESTS)) $(addprefix test-act_small_,$(ACT_SMALL_TESTS))
