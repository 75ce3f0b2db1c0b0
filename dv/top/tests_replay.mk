# Upsets of the use-case-2 campaigns, replayed on the large build against the fault-free wheel and
# AHB streams of the campaign
REPLAY_GOLDEN := $(BUILD_DIR)/top/uc2_large
REPLAY_ARGS := +stream_in=$(REPLAY_GOLDEN)/golden_wheel.txt +ahb_in=$(REPLAY_GOLDEN)/golden_ahb.txt +max_cycles=300000
REPLAY_TESTS := replay_minstret replay_minstret_rollback replay_x25_bit0 replay_x25_bit1 replay_pmpaddr replay_tag

# A main-core minstret upset, alone and in the step whose start was rolled back for a checker
# register-file upset
$(eval $(call top_test,replay_minstret,large,control_short,replay_minstret,$(REPLAY_ARGS)))
$(eval $(call top_test,replay_minstret_rollback,large,control_short,replay_minstret_rollback,$(REPLAY_ARGS)))

# The checker's x25, a device address the program reads once a step, upset in either residue bit
$(eval $(call top_test,replay_x25_bit0,large,control_short,replay_x25_bit0,$(REPLAY_ARGS)))
$(eval $(call top_test,replay_x25_bit1,large,control_short,replay_x25_bit1,$(REPLAY_ARGS)))

# Seed 250 of the campaign on main af03475: a checker pmpaddr upset at a control-step entry is
# rolled back, and a later wheel command differs
$(eval $(call top_test,replay_pmpaddr,large,control_short,replay_pmpaddr,$(REPLAY_ARGS)))

# Seed 138 of the campaign on d9437f6: the top bit of the main core's retire tag, which the
# lockstep catches 5 cycles later, while the I/O log's mark check fails in between
$(eval $(call top_test,replay_tag,large,control_short,replay_tag,$(REPLAY_ARGS)))

$(foreach test,$(REPLAY_TESTS),$(eval test-top_$(test)_large: $(REPLAY_GOLDEN)/golden_wheel.txt))
