# Safety manager, interrupt controller, control-cycle timer, system registers and resets

safety_tests := ladder_retry ladder_rollback ladder_budget ladder_no_ckpt ladder_timeout ladder_drain \
                ladder_drop \
                ladder_reset_pending ladder_window safe_release class_raise lock log_wrap log_upset \
                log_secded \
                burst wdog deadline inject reset upset detail_parity detail_upset ctrl_upset \
                irq_retry_limit
vic_tests    := priority edge_level ack mask reset rollback upset second_edge config_upset \
                pend_set_again reserved
timer_tests  := count tick reset upset state_upset
sys_tests    := regs rst_gen sync upset rst_gen_upset sync_upset tmr

# $(call safety_unit_test,PREFIX,TEST,FILELIST,TOP)
define safety_unit_test
TESTS += $(1)_$(2)
.PHONY: test-$(1)_$(2)
test-$(1)_$(2):
	$$(call sim_run,dv/safety/$(3).f,$(4),1,+test=$(2),$$(BUILD_DIR)/safety/$(1)_$(2))
endef

$(foreach t,$(safety_tests),$(eval $(call safety_unit_test,safety,$(t),tb_safety,tb_safety)))
$(eval $(call safety_unit_test,safety_small,reset,tb_safety_small,tb_safety))
$(eval $(call safety_unit_test,safety_small,wdog,tb_safety_small,tb_safety))
$(eval $(call safety_unit_test,safety_small,upset,tb_safety_small,tb_safety))
$(eval $(call safety_unit_test,safety_small,ctrl_upset,tb_safety_small,tb_safety))
$(eval $(call safety_unit_test,safety_small,log_upset,tb_safety_small,tb_safety))
$(foreach t,$(vic_tests),$(eval $(call safety_unit_test,vic,$(t),tb_vic,tb_vic)))
$(foreach t,$(timer_tests),$(eval $(call safety_unit_test,timer,$(t),tb_timer,tb_timer)))
$(foreach t,$(sys_tests),$(eval $(call safety_unit_test,sys,$(t),tb_sys,tb_sys)))
$(eval $(call safety_unit_test,sys_small,regs,tb_sys_small,tb_sys))
$(eval $(call safety_unit_test,sys_small,upset,tb_sys_small,tb_sys))
