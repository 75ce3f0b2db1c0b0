# Lockstep comparator and recovery unit tests
TESTS += lockstep lockstep_small recovery

test-lockstep:
	$(call sim_run,dv/recovery/tb_lockstep.f,tb_lockstep,1,,$(BUILD_DIR)/recovery/lockstep)

test-lockstep_small:
	$(call sim_run,dv/recovery/tb_lockstep.f,tb_lockstep,1,-GLockstep=0,$(BUILD_DIR)/recovery/lockstep_small)

test-recovery:
	$(call sim_run,dv/recovery/tb_recovery.f,tb_recovery,1,,$(BUILD_DIR)/recovery/recovery)
