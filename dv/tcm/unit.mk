# TCM unit tests

TESTS += tcm_secded tcm_random tcm_race tcm_holdoff tcm_scrub tcm_reset

test-tcm_secded:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=secded,$(BUILD_DIR)/tcm/secded)

test-tcm_random:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=random,$(BUILD_DIR)/tcm/random)

test-tcm_race:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=race,$(BUILD_DIR)/tcm/race)

test-tcm_holdoff:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=holdoff,$(BUILD_DIR)/tcm/holdoff)

test-tcm_scrub:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=scrub,$(BUILD_DIR)/tcm/scrub)

test-tcm_reset:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=reset,$(BUILD_DIR)/tcm/reset)
