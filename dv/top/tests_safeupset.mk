# Upsets of the safety manager's and the actuator unit's triplicated control registers during the
# short control law, checked against a fault-free run with the same settings
SAFEUPSET_PROGRAM := $(SW_DIR)/control_short/control_short.hex
SAFEUPSET_GOLDEN = $(TOP_DIR)/safeupset_golden_$(1)
SAFEUPSET_TMP := tmp.$(shell echo $$PPID)
SAFEUPSET_TESTS := ladder_state_upset wdog_count_upset act_report_upset
safeupset_args = +stream_in=$(call SAFEUPSET_GOLDEN,$(1))/golden_wheel.txt +ahb_in=$(call SAFEUPSET_GOLDEN,$(1))/golden_ahb.txt +max_cycles=300000

# The fault-free run has the watchdog, the deadline monitor and the raised classes of the upset
# runs. It writes into its own folder first, because parallel tests may want the streams at once.
define safeupset_golden
$(call SAFEUPSET_GOLDEN,$(1))/golden_wheel.txt: $(SAFEUPSET_PROGRAM) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +test=ladder_state_upset +safeupset_clean +stream_out=$(call SAFEUPSET_GOLDEN,$(1))/$(SAFEUPSET_TMP)/wheel.txt +ahb_out=$(call SAFEUPSET_GOLDEN,$(1))/$(SAFEUPSET_TMP)/ahb.txt +max_cycles=300000,$(call SAFEUPSET_GOLDEN,$(1))/$(SAFEUPSET_TMP))
	@if [ "$$(COV_STEP)" != plan ]; then \
	  mv $(call SAFEUPSET_GOLDEN,$(1))/$(SAFEUPSET_TMP)/ahb.txt $(call SAFEUPSET_GOLDEN,$(1))/golden_ahb.txt && \
	  mv $(call SAFEUPSET_GOLDEN,$(1))/$(SAFEUPSET_TMP)/wheel.txt $$@; \
	fi
	@rm -rf $(call SAFEUPSET_GOLDEN,$(1))/$(SAFEUPSET_TMP)
endef

$(foreach b,$(TOP_BUILDS),$(eval $(call safeupset_golden,$(b))))
$(foreach t,$(SAFEUPSET_TESTS),$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,$(t),$(b),control_short,$(t),$(call safeupset_args,$(b))))))
$(foreach t,$(SAFEUPSET_TESTS),$(foreach b,$(TOP_BUILDS),$(eval test-top_$(t)_$(b): $(call SAFEUPSET_GOLDEN,$(b))/golden_wheel.txt)))
