# Upsets of the epoch unit's triplicated and parity-checked registers during the short control
# law, compared with a fault-free run of the same build. Both builds take the fault-free streams
# of the use-case-2 run with no flips (dv/top/tests_hardrec.mk writes the small build's).
HARDEP_TESTS := hardep_outstanding hardep_open_first hardep_sb_head hardep_sb_err_valid \
  hardep_sb_tag hardep_ahb_rd hardep_ctrl_all hardep_ctrl_order hardep_sb_flags hardep_sb_lookup \
  hardep_issue_queue hardep_issue_hold

HARDEP_GOLDEN_large := $(BUILD_DIR)/top/uc2_large
HARDEP_GOLDEN_small := $(BUILD_DIR)/top/hardrec_small
HARDEP_ARGS = +stream_in=$(HARDEP_GOLDEN_$(1))/golden_wheel.txt +ahb_in=$(HARDEP_GOLDEN_$(1))/golden_ahb.txt +max_cycles=300000

$(foreach b,$(TOP_BUILDS),$(foreach t,$(HARDEP_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call HARDEP_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))
