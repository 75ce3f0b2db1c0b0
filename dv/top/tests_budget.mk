# Rollback budget, device reads held behind an interrupt entry and a second edge over a rollback
BUDGET_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)

# Tests that share a fault-free run may start it in parallel, so each run writes a folder of its
# own and moves its streams in
BUDGET_RUN := run.$(shell echo $$PPID)

# The fault-free run keeps the scenario's waits and plants nothing
# $(call budget_golden,NAME,BUILD,PROGRAM,SCENARIO)
define budget_golden
$(TOP_DIR)/$(1)_$(2)/golden/wheel.txt: $(SW_DIR)/$(3)/$(3).hex $(BUDGET_SOURCES)
	$$(call sim_run,dv/top/tb_$(2).f,tb_dcls_top,1,+prog=$$< +test=$(4) +budget_dry +stream_out=$$(@D)/$(BUDGET_RUN)/wheel.txt +ahb_out=$$(@D)/$(BUDGET_RUN)/ahb.txt +max_cycles=400000,$$(@D)/$(BUDGET_RUN))
	@if [ "$(COV_STEP)" != plan ]; then \
	  mv $$(@D)/$(BUDGET_RUN)/ahb.txt $$(@D)/ahb.txt && mv $$(@D)/$(BUDGET_RUN)/wheel.txt $$@; \
	fi
	@rm -rf $$(@D)/$(BUDGET_RUN)
endef

# $(call budget_test,NAME,BUILD,PROGRAM,WHEEL,AHB): the fault-free wheel and AHB streams
define budget_test
TESTS += top_$(1)_$(2)
test-top_$(1)_$(2): $(SW_DIR)/$(3)/$(3).hex $(4)
	$$(call sim_run,dv/top/tb_$(2).f,tb_dcls_top,1,+prog=$$< +test=$(1) +stream_in=$(4) +ahb_in=$(5) +max_cycles=400000,$(TOP_DIR)/$(1)_$(2))
endef

# Two and three rollback-class events before a commit, one during a rollback and one more during
# the pending rollback that follows, in the short control law. A fault-free run with the
# scenario's waits gave the same streams, byte for byte, as the use-case-2 run with no flips, so
# the tests compare with that run (dv/top/tests_campaign.mk and dv/top/tests_hardrec.mk).
BUDGET_SHORT_large := $(TOP_DIR)/uc2_large
BUDGET_SHORT_small := $(TOP_DIR)/hardrec_small
$(foreach t,budget_two budget_three budget_during budget_during_spent,$(foreach b,$(TOP_BUILDS),$(eval $(call budget_test,$(t),$(b),control_short,$(BUDGET_SHORT_$(b))/golden_wheel.txt,$(BUDGET_SHORT_$(b))/golden_ahb.txt))))

# An interrupt entry undone by a rollback while the handler's first load waits, and a second rise
# of the source before that rollback
$(foreach t,irq_fifo_hold irq_again,$(foreach b,$(TOP_BUILDS),$(eval $(call budget_golden,$(t),$(b),irq_fifo,$(t)))))
$(foreach t,irq_fifo_hold irq_again,$(foreach b,$(TOP_BUILDS),$(eval $(call budget_test,$(t),$(b),irq_fifo,$(TOP_DIR)/$(t)_$(b)/golden/wheel.txt,$(TOP_DIR)/$(t)_$(b)/golden/ahb.txt))))
