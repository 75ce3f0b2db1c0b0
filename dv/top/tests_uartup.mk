# Upsets of the star-tracker UART receiver and frame parser during the short control law, compared
# with the same fault-free streams as the epoch upset tests
UARTUP_TESTS := uart_count_upset uart_state_upset

$(foreach b,$(TOP_BUILDS),$(foreach t,$(UARTUP_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call HARDEP_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))
