# Line and branch coverage of the RTL and the test plan's cover points under Verilator; runs
# every test of TESTS, adds none
COV_DIR ?= $(BUILD_DIR)/coverage
# Tests listed as known failures are left out here as in make test; their data would not be
# merged anyway, because only passing runs count
COV_TESTS ?= $(filter-out $(KNOWN_FAILURES),$(TESTS))

.PHONY: coverage
coverage:
	@mkdir -p $(BUILD_DIR)
	@COV_DIR=$(COV_DIR) bash dv/coverage/coverage.sh $(COV_TESTS)

# In a coverage run every test target records its Verilator build (COV_STEP=plan) or runs it
# (COV_STEP=run) in place of the simulator, with the same file list, seed and arguments.
# A random start state is Verilator's own random reset, seeded like the test.
ifdef COV_STEP
define sim_run
	@COV_DIR=$(COV_DIR) bash dv/coverage/sim.sh $(COV_STEP) '$(1)' '$(2)' '$(3)' '$(strip $(4))' '$(5)' '$@'
endef
sim_random_init = +verilator+rand+reset+2 +verilator+seed+$(1)
endif
