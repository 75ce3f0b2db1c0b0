# Line and branch coverage of the RTL and the test plan's cover points under Verilator. The
# tests are those of make test, run again; the target adds none.
COV_DIR ?= $(BUILD_DIR)/coverage

# CI measures coverage over every unit test and the top-level tests of the families below, in
# each build that has them. The families reach every part of the top that the unit testbenches
# do not instantiate and every cover point that needs the whole block (Coverage, section "Test
# subset"). A new test of a listed family joins the subset by its name.
COV_TOP_FAMILIES ?= isa_mem_ahb_wait ahb_errors hready apb_race uc5_itcm_ue div irq_reexec \
                    ckpt_restore sb_full
# Unit tests whose every line and branch the rest of the subset reaches too: the arithmetic
# units, the VIC, the SYS block and the small-build variants of the unit testbenches. The
# reference model's own tests hold no RTL.
COV_UNIT_SKIP ?= arith_% vic_% sys_% act_small_% core_small_% safety_small_% sens_small_% \
                 tcm_small_% iss_%
COV_UNIT_TESTS = $(filter-out top_% $(COV_UNIT_SKIP),$(TESTS))
COV_TOP_TESTS = $(filter $(foreach f,$(COV_TOP_FAMILIES),top_$(f)_large top_$(f)_small),$(TESTS))

# Tests listed as known failures are left out as in make test; their data would not be merged
# anyway, because only passing runs count
COV_TESTS ?= $(filter-out $(KNOWN_FAILURES),$(COV_UNIT_TESTS) $(COV_TOP_TESTS))
COV_ALL_TESTS = $(filter-out $(KNOWN_FAILURES),$(TESTS))

.PHONY: coverage coverage-all
coverage:
	@mkdir -p $(BUILD_DIR)
	@COV_DIR=$(COV_DIR) bash dv/coverage/coverage.sh $(COV_TESTS)

# The whole suite under Verilator, before each release and after a change to testbench code
# that the two simulators may schedule differently
coverage-all:
	@mkdir -p $(BUILD_DIR)
	@COV_DIR=$(COV_DIR) bash dv/coverage/coverage.sh $(COV_ALL_TESTS)

# In a coverage run every test target records its Verilator build (COV_STEP=plan) or runs it
# (COV_STEP=run) in place of the simulator, with the same file list, seed and arguments.
# A random start state is Verilator's own random reset, seeded like the test.
ifdef COV_STEP
define sim_run
	@COV_DIR=$(COV_DIR) bash dv/coverage/sim.sh $(COV_STEP) '$(1)' '$(2)' '$(3)' '$(strip $(4))' '$(5)' '$@'
endef
sim_random_init = +verilator+rand+reset+2 +verilator+seed+$(1)
endif
