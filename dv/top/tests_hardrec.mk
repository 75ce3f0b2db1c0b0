# Single upsets of the recovery unit's, lockstep's and VIC's protected registers during the short
# control law, checked against the fault-free wheel and AHB streams and the reference model
HARDREC_PROGRAM := $(SW_DIR)/control_short/control_short.hex
HARDREC_GOLDEN_large := $(BUILD_DIR)/top/uc2_large
HARDREC_GOLDEN_small := $(BUILD_DIR)/top/hardrec_small
hardrec_args = +stream_in=$(HARDREC_GOLDEN_$(1))/golden_wheel.txt +ahb_in=$(HARDREC_GOLDEN_$(1))/golden_ahb.txt +max_cycles=300000

# The small build has no use-case-2 run of its own, so its fault-free streams are written here,
# each run into its own folder first because parallel tests may want them at once
HARDREC_GOLDEN_TMP := $(HARDREC_GOLDEN_small)/golden.$(shell echo $$PPID)
$(HARDREC_GOLDEN_small)/golden_wheel.txt: $(HARDREC_PROGRAM) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)
	$(call sim_run,dv/top/tb_small.f,tb_dcls_top,1,+prog=$< +test=uc2 +flips=0 +stream_out=$(HARDREC_GOLDEN_TMP)/wheel.txt +ahb_out=$(HARDREC_GOLDEN_TMP)/ahb.txt +max_cycles=300000,$(HARDREC_GOLDEN_TMP))
	@if [ "$(COV_STEP)" != plan ]; then \
	  mv $(HARDREC_GOLDEN_TMP)/ahb.txt $(HARDREC_GOLDEN_small)/golden_ahb.txt && mv $(HARDREC_GOLDEN_TMP)/wheel.txt $@; \
	fi
	@rm -rf $(HARDREC_GOLDEN_TMP)

# Both builds: rollback state at rest and its restore-error valid bit, the retry's error valid
# bits and its state in a retry, the checkpoint's source check and walker report, the lockstep's
# control after the compare, the verified retire's next PC, and a VIC pending bit
HARDREC_BOTH := hardrec_rollback_state hardrec_rollback_valid hardrec_retry_valid hardrec_retry_busy \
                hardrec_ckpt_valid hardrec_lockstep_control hardrec_vret_npc hardrec_vic_pending

# Large build only, where a comparator flip starts the rollback: the rollback state and the VIC's
# unconfirmed entries while the rollback runs
HARDREC_LARGE := hardrec_rollback_busy hardrec_vic_rollback

$(foreach t,$(HARDREC_BOTH),$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,$(t),$(b),control_short,$(t),$(call hardrec_args,$(b))))))
$(foreach t,$(HARDREC_LARGE),$(eval $(call top_test,$(t),large,control_short,$(t),$(call hardrec_args,large))))

$(foreach t,$(HARDREC_BOTH) $(HARDREC_LARGE),$(eval test-top_$(t)_large: $(HARDREC_GOLDEN_large)/golden_wheel.txt))
$(foreach t,$(HARDREC_BOTH),$(eval test-top_$(t)_small: $(HARDREC_GOLDEN_small)/golden_wheel.txt))
