# Epoch unit tests: one testbench, the test picked by +test

EPOCH_TB := dv/epoch/tb_epoch_unit.f
EPOCH_TESTS := random mix stress off long_epochs log_fill sbfull_lag dr01_on dr01_off \
  case3_rollback case3_retry replay_div replay_verified sb_commit_err sb_meta_released sb_ostage_data sb_forward_data \
  sb_uncommit_err sb_early_release sb_watermark reset late_commit \
  upset_ctrl upset_sb upset_issue sb_meta_copy sb_tag_release sb_wait_on sb_wait_off \
  irq_hold upset_router upset_log tag_order ahb_void

TESTS += $(addprefix epoch_,$(EPOCH_TESTS))

define epoch_test
test-epoch_$(1):
	$$(call sim_run,$(EPOCH_TB),tb_epoch_unit,$(2),+test=$(1),$$(BUILD_DIR)/epoch/$(1))
endef

$(eval $(call epoch_test,random,1))
$(eval $(call epoch_test,mix,3))
$(eval $(call epoch_test,stress,10))
$(eval $(call epoch_test,late_commit,1))
$(eval $(call epoch_test,tag_order,1))
$(eval $(call epoch_test,off,1))
$(eval $(call epoch_test,long_epochs,1))
$(eval $(call epoch_test,log_fill,1))
$(eval $(call epoch_test,sbfull_lag,1))
$(eval $(call epoch_test,dr01_on,1))
$(eval $(call epoch_test,dr01_off,1))
$(eval $(call epoch_test,case3_rollback,1))
$(eval $(call epoch_test,case3_retry,1))
$(eval $(call epoch_test,replay_div,1))
$(eval $(call epoch_test,replay_verified,1))
$(eval $(call epoch_test,sb_commit_err,1))
$(eval $(call epoch_test,sb_meta_released,1))
$(eval $(call epoch_test,sb_ostage_data,1))
$(eval $(call epoch_test,sb_forward_data,1))
$(eval $(call epoch_test,sb_uncommit_err,1))
$(eval $(call epoch_test,sb_early_release,1))
$(eval $(call epoch_test,sb_watermark,1))
$(eval $(call epoch_test,reset,2))
$(eval $(call epoch_test,upset_ctrl,1))
$(eval $(call epoch_test,upset_sb,1))
$(eval $(call epoch_test,upset_issue,1))
$(eval $(call epoch_test,upset_router,1))
$(eval $(call epoch_test,upset_log,1))
$(eval $(call epoch_test,sb_meta_copy,1))
$(eval $(call epoch_test,sb_tag_release,1))
$(eval $(call epoch_test,sb_wait_on,1))
$(eval $(call epoch_test,sb_wait_off,1))
$(eval $(call epoch_test,irq_hold,1))
$(eval $(call epoch_test,ahb_void,1))
