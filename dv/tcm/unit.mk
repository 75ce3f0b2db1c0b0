# TCM unit tests

TESTS += tcm_secded tcm_random tcm_upset tcm_race tcm_ce_race tcm_holdoff tcm_scrub tcm_reset tcm_init tcm_init_upset tcm_denied
TESTS += tcm_small_random tcm_small_reset tcm_small_init tcm_err_merge

test-tcm_secded:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=secded,$(BUILD_DIR)/tcm/secded)

test-tcm_random:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=random,$(BUILD_DIR)/tcm/random)

test-tcm_upset:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=upset,$(BUILD_DIR)/tcm/upset)

test-tcm_race:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=race,$(BUILD_DIR)/tcm/race)

# DR-07: the error met by a read is counted when a whole-word store right behind it wins
test-tcm_ce_race:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=ce_race,$(BUILD_DIR)/tcm/ce_race)

test-tcm_holdoff:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=holdoff,$(BUILD_DIR)/tcm/holdoff)

test-tcm_scrub:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=scrub,$(BUILD_DIR)/tcm/scrub)

test-tcm_reset:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=reset,$(BUILD_DIR)/tcm/reset)

test-tcm_init:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=init,$(BUILD_DIR)/tcm/init)

# Upsets of the clearing flags while the array is cleared, then of every flag under traffic
test-tcm_init_upset:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=init_upset,$(BUILD_DIR)/tcm/init_upset)

test-tcm_denied:
	$(call sim_run,dv/tcm/tb_tcm.f,tb_tcm,1,+test=denied,$(BUILD_DIR)/tcm/denied)

# Small build: 32 KiB, no fetch port
test-tcm_small_random:
	$(call sim_run,dv/tcm/tb_tcm_small.f,tb_tcm_small,2,+test=random,$(BUILD_DIR)/tcm/small_random)

test-tcm_small_reset:
	$(call sim_run,dv/tcm/tb_tcm_small.f,tb_tcm_small,2,+test=reset,$(BUILD_DIR)/tcm/small_reset)

test-tcm_small_init:
	$(call sim_run,dv/tcm/tb_tcm_small.f,tb_tcm_small,2,+test=init,$(BUILD_DIR)/tcm/small_init)

# Error events of both TCMs onto one source
test-tcm_err_merge:
	$(call sim_run,dv/tcm/tb_tcm_err_merge.f,tb_tcm_err_merge,1,,$(BUILD_DIR)/tcm/err_merge)

# DR-07 proof on a reduced-size TCM; not part of TESTS
.PHONY: formal-tcm
formal-tcm:
	$(MAKE) -C formal/tcm formal BUILD_DIR=$(abspath $(BUILD_DIR))/tcm/formal
