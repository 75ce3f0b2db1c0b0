# Upsets of the star-tracker frame path, the timer phase and the SPI transfer settings during the
# short control law, compared with the same fault-free streams as the epoch upset tests
SENSUP_TESTS := tracker_frame_upset timer_phase_upset spi_cfg_upset

$(foreach b,$(TOP_BUILDS),$(foreach t,$(SENSUP_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call HARDEP_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))
