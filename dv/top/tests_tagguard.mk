# Upsets of the main core's tag register at chosen instructions of the short control law, on the
# large build against the campaign's fault-free wheel and AHB streams
TAGGUARD_TESTS := tagguard_store_bit9 tagguard_store_bit0 tagguard_entry_bit4 tagguard_commit_bit9 \
  tagguard_commit_bit8 tagguard_commit_late_bit9 tagguard_read_bit9 tagguard_read_bit1 \
  tagguard_inflight_bit9

$(foreach t,$(TAGGUARD_TESTS),$(eval $(call top_test,$(t),large,control_short,$(t),$(REPLAY_ARGS))))
$(foreach t,$(TAGGUARD_TESTS),$(eval test-top_$(t)_large: $(REPLAY_GOLDEN)/golden_wheel.txt))
