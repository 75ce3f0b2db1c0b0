# Escapes of the use-case-2 campaign, replayed as directed tests on the large build. Each run must
# reproduce the fault-free wheel and AHB streams of the campaign.
ESC_GOLDEN := $(BUILD_DIR)/top/uc2_large
ESC_ARGS := +stream_in=$(ESC_GOLDEN)/golden_wheel.txt +ahb_in=$(ESC_GOLDEN)/golden_ahb.txt +max_cycles=300000
ESC_TESTS := fetch_hold_addr fetch_hold_pend idle_upset_halt idle_upset_fetch idle_upset_tag \
             idle_serial_upset idle_signature_upset idle_count_upset signature_heal_match

# Retires verified while a fetch mismatch was held
$(eval $(call top_test,fetch_hold_addr,large,control_short,fetch_hold_addr,$(ESC_ARGS)))
$(eval $(call top_test,fetch_hold_pend,large,control_short,fetch_hold_pend,$(ESC_ARGS)))

# An upset in the idle wait shows at the next step, and a second upset follows its rollback
$(eval $(call top_test,idle_upset_halt,large,control_short,idle_upset_halt,$(ESC_ARGS)))
$(eval $(call top_test,idle_upset_fetch,large,control_short,idle_upset_fetch,$(ESC_ARGS)))
$(eval $(call top_test,idle_upset_tag,large,control_short,idle_upset_tag,$(ESC_ARGS)))

# Control-state compare while the cores sleep: upsets that heal at once cost nothing, and an
# upset of the fetch count is caught
$(eval $(call top_test,idle_serial_upset,large,control_short,idle_serial_upset,$(ESC_ARGS)))
$(eval $(call top_test,idle_signature_upset,large,control_short,idle_signature_upset,$(ESC_ARGS)))
$(eval $(call top_test,idle_count_upset,large,control_short,idle_count_upset,$(ESC_ARGS)))

$(foreach test,$(ESC_TESTS),$(eval test-top_$(test)_large: $(ESC_GOLDEN)/golden_wheel.txt))

# A signature difference that heals must not withhold the match of a device read
$(eval $(call top_test,signature_heal_match,large,control_short,signature_heal_match,$(ESC_ARGS)))
