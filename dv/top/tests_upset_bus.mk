# Upsets of the reset generator, the interrupt synchronizers, the APB subordinate's transfer and
# the error injector, compared with a fault-free run of the same build. The short control law
# takes the epoch upset tests' fault-free streams; the interrupt test runs irq_fifo and writes
# its own with a run that keeps its waits and plants nothing.
BUSUP_TESTS := reset_sync_upset apb_capture_upset inject_event_upset
BUSUP_RUN := run.$(shell echo $$PPID)
BUSUP_IRQ_GOLDEN = $(TOP_DIR)/irq_sync_upset_$(1)/golden

define busup_irq_golden
$(call BUSUP_IRQ_GOLDEN,$(1))/wheel.txt: $(SW_DIR)/irq_fifo/irq_fifo.hex $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +test=irq_sync_upset +busup_dry +stream_out=$$(@D)/$(BUSUP_RUN)/wheel.txt +ahb_out=$$(@D)/$(BUSUP_RUN)/ahb.txt +max_cycles=400000,$$(@D)/$(BUSUP_RUN))
	@if [ "$(COV_STEP)" != plan ]; then \
	  mv $$(@D)/$(BUSUP_RUN)/ahb.txt $$(@D)/ahb.txt && mv $$(@D)/$(BUSUP_RUN)/wheel.txt $$@; \
	fi
	@rm -rf $$(@D)/$(BUSUP_RUN)
endef

$(foreach b,$(TOP_BUILDS),$(foreach t,$(BUSUP_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call HARDEP_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))

$(foreach b,$(TOP_BUILDS),\
  $(eval $(call busup_irq_golden,$(b)))\
  $(eval $(call top_test,irq_sync_upset,$(b),irq_fifo,irq_sync_upset,+stream_in=$(call BUSUP_IRQ_GOLDEN,$(b))/wheel.txt +ahb_in=$(call BUSUP_IRQ_GOLDEN,$(b))/ahb.txt +max_cycles=400000))\
  $(eval test-top_irq_sync_upset_$(b): $(call BUSUP_IRQ_GOLDEN,$(b))/wheel.txt))
