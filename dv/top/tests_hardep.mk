# Upsets of the epoch unit's triplicated and parity-checked registers during the short control
# law, compared with a fault-free run of the same build. The large build takes the campaign's
# fault-free streams; the small build writes its own with a run that plants nothing.
HARDEP_TESTS := hardep_outstanding hardep_open_first hardep_sb_head hardep_sb_err_valid \
  hardep_sb_tag hardep_ahb_rd hardep_ctrl_all hardep_ctrl_order hardep_sb_flags hardep_sb_lookup \
  hardep_issue_queue hardep_issue_hold

HARDEP_GOLDEN_large := $(BUILD_DIR)/top/uc2_large
HARDEP_GOLDEN_small := $(BUILD_DIR)/top/hardep_small
HARDEP_ARGS = +stream_in=$(HARDEP_GOLDEN_$(1))/golden_wheel.txt +ahb_in=$(HARDEP_GOLDEN_$(1))/golden_ahb.txt +max_cycles=300000

# Parallel tests may all want the small build's streams, so each writes its own copy and moves it in
HARDEP_GOLDEN_TMP := $(HARDEP_GOLDEN_small)/golden.$(shell echo $$PPID)
$(HARDEP_GOLDEN_small)/golden_wheel.txt: $(UC2_PROGRAM) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)
	$(call sim_run,dv/top/tb_small.f,tb_dcls_top,1,+prog=$< +test=hardep_outstanding +hardep_dry +stream_out=$(HARDEP_GOLDEN_TMP)/wheel.txt +ahb_out=$(HARDEP_GOLDEN_TMP)/ahb.txt +max_cycles=300000,$(HARDEP_GOLDEN_TMP))
	@if [ "$(COV_STEP)" != plan ]; then \
	  mv $(HARDEP_GOLDEN_TMP)/ahb.txt $(HARDEP_GOLDEN_small)/golden_ahb.txt && mv $(HARDEP_GOLDEN_TMP)/wheel.txt $@; \
	fi
	@rm -rf $(HARDEP_GOLDEN_TMP)

$(foreach b,$(TOP_BUILDS),$(foreach t,$(HARDEP_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call HARDEP_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))
