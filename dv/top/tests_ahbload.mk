# A retry and a rollback over an AHB memory load queued behind released stores (review row
# R10-2), on the bus setting of uc3_worst, each compared with a fault-free run of its build
AHBLOAD_PROGRAM := ahb_load_recovery
AHBLOAD_REGION := $(SW_DIR)/$(AHBLOAD_PROGRAM)/region.txt
AHBLOAD_GOLDEN = $(TOP_DIR)/ahb_load_golden_$(1)
AHBLOAD_TMP := tmp.$(shell echo $$PPID)
AHBLOAD_TESTS := ahb_load_retry ahb_load_rollback
AHBLOAD_BUS := +worst_region=$(AHBLOAD_REGION) +ahb_wait_min=200 +ahb_wait_max=200 +max_cycles=100000
ahbload_args = $(AHBLOAD_BUS) +stream_in=$(call AHBLOAD_GOLDEN,$(1))/golden_wheel.txt +ahb_in=$(call AHBLOAD_GOLDEN,$(1))/golden_ahb.txt

$(AHBLOAD_REGION): $(SW_DIR)/$(AHBLOAD_PROGRAM)/$(AHBLOAD_PROGRAM).hex
	$(RV_PREFIX)nm $(SW_DIR)/$(AHBLOAD_PROGRAM)/$(AHBLOAD_PROGRAM).elf | \
	  awk '$$3 == "worst_region" { lo = $$1 } $$3 == "worst_add" { add = $$1 } \
	       END { if (lo == "" || add == "") exit 1; print lo, add }' > $@.$$$$ && mv $@.$$$$ $@

# The fault-free run writes into its own folder first, because both tests may want the streams
# at once
define ahbload_golden
$(call AHBLOAD_GOLDEN,$(1))/golden_wheel.txt: $(SW_DIR)/$(AHBLOAD_PROGRAM)/$(AHBLOAD_PROGRAM).hex $(AHBLOAD_REGION) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +test=ahb_load_retry +ahb_load_clean $(AHBLOAD_BUS) +stream_out=$(call AHBLOAD_GOLDEN,$(1))/$(AHBLOAD_TMP)/wheel.txt +ahb_out=$(call AHBLOAD_GOLDEN,$(1))/$(AHBLOAD_TMP)/ahb.txt,$(call AHBLOAD_GOLDEN,$(1))/$(AHBLOAD_TMP))
	@if [ "$$(COV_STEP)" != plan ]; then \
	  mv $(call AHBLOAD_GOLDEN,$(1))/$(AHBLOAD_TMP)/ahb.txt $(call AHBLOAD_GOLDEN,$(1))/golden_ahb.txt && \
	  mv $(call AHBLOAD_GOLDEN,$(1))/$(AHBLOAD_TMP)/wheel.txt $$@; \
	fi
	@rm -rf $(call AHBLOAD_GOLDEN,$(1))/$(AHBLOAD_TMP)
endef

$(foreach b,$(TOP_BUILDS),$(eval $(call ahbload_golden,$(b))))
$(foreach t,$(AHBLOAD_TESTS),$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,$(t),$(b),$(AHBLOAD_PROGRAM),$(t),$(call ahbload_args,$(b))))))
$(foreach t,$(AHBLOAD_TESTS),$(foreach b,$(TOP_BUILDS),$(eval test-top_$(t)_$(b): $(AHBLOAD_REGION) $(call AHBLOAD_GOLDEN,$(b))/golden_wheel.txt)))
