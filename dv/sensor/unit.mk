# Sensor unit tests, large build and small build
SENS_TESTS       := modes checks stale snapshot uart uart_fast inject reset upset frame_upset \
                    sample_upset uart_upset
SENS_SMALL_TESTS := modes checks stale uart inject upset frame_upset sample_upset uart_upset

TESTS += $(addprefix sens_,$(SENS_TESTS)) $(addprefix sens_small_,$(SENS_SMALL_TESTS))

$(addprefix test-sens_,$(SENS_TESTS)): test-sens_%:
	$(call sim_run,dv/sensor/tb_sensor.f,tb_sensor,1,+test=$*,$(BUILD_DIR)/sensor/$*)

$(addprefix test-sens_small_,$(SENS_SMALL_TESTS)): test-sens_small_%:
	$(call sim_run,dv/sensor/tb_sensor_small.f,tb_sensor,1,+test=$*,$(BUILD_DIR)/sensor/small_$*)

.PHONY: $(addprefix test-sens_,$(SENS_TESTS)) $(addprefix test-sens_small_,$(SENS_SMALL_TESTS))
