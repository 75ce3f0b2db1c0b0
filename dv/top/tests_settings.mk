# Upsets of triplicated settings during the short control law, checked against a fault-free run
# with the same settings, and the retry count of an instruction flagged three times
SETTINGS_PROGRAM := $(SW_DIR)/control_short/control_short.hex
SETTINGS_GOLDEN = $(TOP_DIR)/settings_golden_$(1)
SETTINGS_TMP := tmp.$(shell echo $$PPID)
settings_args = +stream_in=$(call SETTINGS_GOLDEN,$(1))/golden_wheel.txt +ahb_in=$(call SETTINGS_GOLDEN,$(1))/golden_ahb.txt +max_cycles=300000

# The fault-free run keeps the watchdog on as the upset run does. Each run writes into its own
# folder first, because parallel tests may want the streams at once.
define settings_golden
$(call SETTINGS_GOLDEN,$(1))/golden_wheel.txt: $(SETTINGS_PROGRAM) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +test=settings_upset +settings_clean +stream_out=$(call SETTINGS_GOLDEN,$(1))/$(SETTINGS_TMP)/wheel.txt +ahb_out=$(call SETTINGS_GOLDEN,$(1))/$(SETTINGS_TMP)/ahb.txt +max_cycles=300000,$(call SETTINGS_GOLDEN,$(1))/$(SETTINGS_TMP))
	@if [ "$$(COV_STEP)" != plan ]; then \
	  mv $(call SETTINGS_GOLDEN,$(1))/$(SETTINGS_TMP)/ahb.txt $(call SETTINGS_GOLDEN,$(1))/golden_ahb.txt && \
	  mv $(call SETTINGS_GOLDEN,$(1))/$(SETTINGS_TMP)/wheel.txt $$@; \
	fi
	@rm -rf $(call SETTINGS_GOLDEN,$(1))/$(SETTINGS_TMP)
endef

$(foreach b,$(TOP_BUILDS),$(eval $(call settings_golden,$(b))))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,settings_upset,$(b),control_short,settings_upset,$(call settings_args,$(b)))))
$(foreach b,$(TOP_BUILDS),$(eval test-top_settings_upset_$(b): $(call SETTINGS_GOLDEN,$(b))/golden_wheel.txt))

# A stuck divider bit flags the program's only division three times: SYS.RETRIES must read 2
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,retry_limit_count,$(b),retry_count,retry_limit_count,+max_cycles=300000)))
# The same with the safety interrupt enabled for ERR_RESIDUE, which must not change the outcome
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,retry_limit_irq,$(b),retry_count,retry_limit_irq,+max_cycles=300000)))
