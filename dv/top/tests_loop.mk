# Use case 6: the slew of the control law against the plant with one upset per 10,000 cycles on
# average. A fault-free run of each build writes its end attitude, and every run with upsets
# must end within 0.01 degree of it. The program runs the watchdog and resumes the slew after a
# core reset, as a flight program would.
# This file is read ahead of dv/top/unit.mk, so it sets up what it needs itself
include sw/sw.mk
UC6_DIR := $(BUILD_DIR)/top
UC6_BUILDS := large small
UC6_PROGRAM := $(SW_DIR)/control_slew/control_slew.hex
UC6_ARGS := +test=loop +plant +max_cycles=800000

define top_uc6_test
$(UC6_DIR)/uc6_$(1)/golden.txt: $(UC6_PROGRAM)
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< $(UC6_ARGS) +fault_free +attitude_out=$$@,$(UC6_DIR)/uc6_$(1)/golden)

TESTS += top_uc6_$(1)
test-top_uc6_$(1): $(UC6_PROGRAM) $(UC6_DIR)/uc6_$(1)/golden.txt
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< $(UC6_ARGS) +attitude_in=$(UC6_DIR)/uc6_$(1)/golden.txt,$(UC6_DIR)/uc6_$(1)/ci)
endef
$(foreach b,$(UC6_BUILDS),$(eval $(call top_uc6_test,$(b))))

# A flip of bit 0 of the checker's x24, which holds the timer's tick-count address in the
# program's main loop, stops the program with no error event (campaign run 5, large build). Retry
# or rollback must recover it, with no watchdog expiry or core reset.
TESTS += top_uc6_reg_hang_large
test-top_uc6_reg_hang_large: $(UC6_PROGRAM) $(UC6_DIR)/uc6_large/golden.txt
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$(UC6_PROGRAM) $(UC6_ARGS) +attitude_in=$(UC6_DIR)/uc6_large/golden.txt +uc6_recover +uc6_upset0=371917:checker:x24:0,$(UC6_DIR)/uc6_reg_hang_large)

# The campaign, outside CI: 30 seeds on each build. The figure of a build is the largest
# deviation over its runs. UC6_EXTRA=+no_flops leaves the flop flips out, to tell the kinds of
# upset apart, and UC6_CAMPAIGN names the folder of the runs.
UC6_RUNS := $(shell seq 1 30)
UC6_EXTRA ?=
UC6_CAMPAIGN ?= uc6_campaign
UC6_CAMPAIGN_BUILDS ?= $(UC6_BUILDS)
define uc6_campaign_run
.PHONY: uc6-run-$(1)-$(2)
uc6-run-$(1)-$(2): $(UC6_PROGRAM) $(UC6_DIR)/uc6_$(1)/golden.txt
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,$(2),+prog=$(UC6_PROGRAM) $(UC6_ARGS) $(UC6_EXTRA) +attitude_in=$(UC6_DIR)/uc6_$(1)/golden.txt,$(UC6_DIR)/$(UC6_CAMPAIGN)_$(1)/run_$(2))
endef
$(foreach b,$(UC6_BUILDS),$(foreach run,$(UC6_RUNS),$(eval $(call uc6_campaign_run,$(b),$(run)))))

.PHONY: campaign-uc6 uc6-campaign-runs
UC6_LOGS = $(foreach b,$(UC6_CAMPAIGN_BUILDS),$(UC6_DIR)/$(UC6_CAMPAIGN)_$(b)/run_*/sim.log)
uc6-campaign-runs: $(foreach b,$(UC6_CAMPAIGN_BUILDS),$(foreach run,$(UC6_RUNS),uc6-run-$(b)-$(run)))

# A run without a deviation line counts as failed, never as zero, and so does a run with an error
# line, such as a design assertion. UC6_CAMPAIGN_BUILDS=small runs one build only, and
# campaign-uc6-summary prints the figures of the runs already in the folders.
campaign-uc6:
	-@$(MAKE) --no-print-directory -k uc6-campaign-runs
	@$(MAKE) --no-print-directory campaign-uc6-summary

.PHONY: campaign-uc6-summary
campaign-uc6-summary:
	@for b in $(UC6_CAMPAIGN_BUILDS); do \
	  for log in $(UC6_DIR)/$(UC6_CAMPAIGN)_$$b/run_*/sim.log; do \
	    grep -h '^MEASURE uc6 upsets' $$log | tr -d ',;' | \
	      awk '{ print "upsets", $$4, $$7, $$9, $$11, $$13, $$15, $$18, $$21, $$23, $$25, $$28, $$38, $$39 + 0 }'; \
	    grep -h '^MEASURE uc6: end attitude' $$log | awk '{ print "deviation", $$5 }'; \
	  done | awk -v build=$$b -v runs=$(words $(UC6_RUNS)) \
	    '$$1 == "upsets" { for (i = 2; i <= NF; i++) sum[i] += $$i } \
	     $$1 == "deviation" { n++; if ($$2 > worst) worst = $$2; total += $$2 } \
	     END { printf "MEASURE campaign-uc6 %s: %d of %d runs compared, %d upsets (%d ALU, %d shifter, %d multiplier, %d divider, %d register file, %d core flops), %d retries, %d rollbacks, %d core resets, %d watchdog expiries, %d runs in safe mode, %d failure exits, end attitude mean %.6f worst %.6f deg from the fault-free run (target 0.01)\n", \
	           build, n, runs, sum[2], sum[3], sum[4], sum[5], sum[6], sum[7], sum[8], sum[9], sum[10], sum[11], sum[12], sum[13], sum[14], n ? total / n : 0, worst }'; \
	  echo "$$b: $$( { grep -L '^TEST PASSED' $(UC6_DIR)/$(UC6_CAMPAIGN)_$$b/run_*/sim.log; grep -l '^ERROR' $(UC6_DIR)/$(UC6_CAMPAIGN)_$$b/run_*/sim.log; } | sort -u | wc -l) runs failed"; \
	done
	@! { grep -L '^TEST PASSED' $(UC6_LOGS); grep -l '^ERROR' $(UC6_LOGS); } | grep -q .
