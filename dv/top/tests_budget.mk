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

# $(call budget_test,NAME,BUILD,PROGRAM,GOLDEN)
define budget_test
TESTS += top_$(1)_$(2)
test-top_$(1)_$(2): $(SW_DIR)/$(3)/$(3).hex $(TOP_DIR)/$(4)_$(2)/golden/wheel.txt
	$$(call sim_run,dv/top/tb_$(2).f,tb_dcls_top,1,+prog=$$< +test=$(1) +stream_in=$(TOP_DIR)/$(4)_$(2)/golden/wheel.txt +ahb_in=$(TOP_DIR)/$(4)_$(2)/golden/ahb.txt +max_cycles=400000,$(TOP_DIR)/$(1)_$(2))
endef

# Two and three rollback-class events before a commit, one during a rollback and one more during
# the pending rollback that follows, in the short control law; the tests share one fault-free run
$(foreach b,$(TOP_BUILDS),$(eval $(call budget_golden,budget_two,$(b),control_short,budget_two)))
$(foreach t,budget_two budget_three budget_during budget_during_spent,$(foreach b,$(TOP_BUILDS),$(eval $(call budget_test,$(t),$(b),control_short,budget_two))))

# An interrupt entry undone by a rollback while the handler's first load waits, and a second rise
# of the source before that rollback
$(foreach t,irq_fifo_hold irq_again,$(foreach b,$(TOP_BUILDS),$(eval $(call budget_golden,$(t),$(b),irq_fifo,$(t)))))
$(foreach t,irq_fifo_hold irq_again,$(foreach b,$(TOP_BUILDS),$(eval $(call budget_test,$(t),$(b),irq_fifo,$(t)))))
