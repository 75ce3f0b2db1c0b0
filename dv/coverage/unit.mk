# Line and branch coverage of the RTL under Verilator; runs the tests of TESTS, adds none
COV_DIR ?= $(BUILD_DIR)/coverage

# Tests without RTL, and the random-state tests, which need the simulator's own option
COV_SKIP  := iss_isa iss_rollback_mem iss_rollback_traps top_random_init_large top_random_init_small
COV_TESTS ?= $(filter-out $(COV_SKIP),$(TESTS))

.PHONY: coverage
coverage:
	@COV_DIR=$(COV_DIR) bash dv/coverage/coverage.sh $(COV_TESTS)

# In a coverage run every test target records its Verilator build (COV_STEP=plan) or runs it
# (COV_STEP=run) in place of the simulator, with the same file list, seed and arguments.
ifdef COV_STEP
define sim_run
	@COV_DIR=$(COV_DIR) bash dv/coverage/sim.sh $(COV_STEP) '$(1)' '$(2)' '$(3)' '$(strip $(4))' '$(5)'
endef
endif
