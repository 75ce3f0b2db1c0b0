# Core unit tests: the core alone with behavioural TCMs, checked against the reference model
include sw/sw.mk

CORE_DIR   := $(BUILD_DIR)/core
CORE_PROGS := hazards system irq

# Tests run in parallel and share these images, so each is written under a private name first
$(CORE_DIR)/prog/%.hex: dv/core/prog/%.S $(SW_COMMON_SRC) $(SW_DEPS)
	@mkdir -p $(dir $@)
	@$(RV_CC) $(RV_CFLAGS) -Tsw/common/link.ld -o $(@:.hex=.elf).$$$$ $(SW_COMMON_SRC) $< $(RV_LDFLAGS) && \
	  $(RV_OBJCOPY) -O binary $(@:.hex=.elf).$$$$ $(@:.hex=.bin).$$$$ && \
	  truncate -s %4 $(@:.hex=.bin).$$$$ && \
	  od -An -v -tx4 -w4 $(@:.hex=.bin).$$$$ | tr -d ' ' > $@.$$$$ && \
	  mv $(@:.hex=.elf).$$$$ $(@:.hex=.elf) && rm -f $(@:.hex=.bin).$$$$ && mv $@.$$$$ $@

core_hex = $(if $(filter $(1),$(CORE_PROGS)),$(CORE_DIR)/prog/$(1).hex,$(SW_DIR)/$(1)/$(1).hex)

# $(call core_test,NAME,PROGRAM,FILELIST,SEED,ARGS)
define core_test
TESTS += core_$(1)
test-core_$(1): $(call core_hex,$(2))
	$$(call sim_run,dv/core/$(3).f,tb_core,$(4),+hex=$(call core_hex,$(2)) $(5),$(CORE_DIR)/$(1))
endef

CORE_STRESS := +fetch_stall=30 +dreq_stall=30 +issue_stall=15 +verify_delay=6 +verify_lag +dev_latency=11

$(eval $(call core_test,isa_alu,isa_alu,tb_core,1,))
$(eval $(call core_test,isa_branch,isa_branch,tb_core,1,))
$(eval $(call core_test,isa_mem,isa_mem,tb_core,1,))
$(eval $(call core_test,isa_muldiv,isa_muldiv,tb_core,1,))
$(eval $(call core_test,isa_rvc,isa_rvc,tb_core,1,))
$(eval $(call core_test,traps,exc_traps,tb_core,1,))
$(eval $(call core_test,hazards,hazards,tb_core,1,))
$(eval $(call core_test,system,system,tb_core,1,+load_err_addr=40000100))
$(eval $(call core_test,irq,irq,tb_core,1,+irq_every=150 +irq_id=3 +min_irqs=12))
$(eval $(call core_test,stress_mem,isa_mem,tb_core,2,$(CORE_STRESS)))
$(eval $(call core_test,stress_hazards,hazards,tb_core,3,$(CORE_STRESS)))
$(eval $(call core_test,stress_system,system,tb_core,4,$(CORE_STRESS) +load_err_addr=40000100))
$(eval $(call core_test,flush_muldiv,isa_muldiv,tb_core,1,+flush_every=53 +min_flushes=20))
$(eval $(call core_test,flush_div,hazards,tb_core,1,+flush_on_div=6 +min_flushes=1))
$(eval $(call core_test,flush_traps,exc_traps,tb_core,1,+flush_every=41 +min_flushes=40))
$(eval $(call core_test,flush_irq,irq,tb_core,5,+irq_every=130 +irq_id=3 +min_irqs=12 +flush_every=211 +min_flushes=5))
$(eval $(call core_test,small_system,system,tb_core_small,1,+load_err_addr=40000100))
$(eval $(call core_test,inj_all,isa_muldiv,tb_core,1,+inj_every=41 +min_flags=10))
$(eval $(call core_test,inj_alu,isa_alu,tb_core,1,+inj_every=31 +inj_units=26 +min_flags=5))
$(eval $(call core_test,inj_stress,hazards,tb_core,2,$(CORE_STRESS) +inj_every=37 +min_flags=5))
$(eval $(call core_test,ecc_fetch,hazards,tb_core,1,+fetch_ecc_addr=00000040 +min_flushes=1))
$(eval $(call core_test,ecc_load,hazards,tb_core,1,+load_ecc_addr=10000000 +min_flushes=1))
$(eval $(call core_test,mix_irq,irq,tb_core,35,$(CORE_STRESS) +irq_every=235 +irq_id=3 +inj_every=75 +flush_every=335 +min_irqs=12))
$(eval $(call core_test,mix_system,system,tb_core,20,$(CORE_STRESS) +load_err_addr=40000100 +inj_every=57 +flush_every=227))
$(eval $(call core_test,reset_system,system,tb_core,6,$(CORE_STRESS) +load_err_addr=40000100 +reset_at=300))
$(eval $(call core_test,reset_irq,irq,tb_core,7,+irq_every=150 +irq_id=3 +min_irqs=12 +reset_at=900))
$(eval $(call core_test,fast_verify,exc_traps,tb_core,8,+verify_delay=2 +verify_lag))
