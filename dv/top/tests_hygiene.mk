# Random start state on more seeds, and a refused fetch kept off the ITCM.
# This file is read before dv/top/unit.mk, so it brings in the program rules itself and
# names the top-level build folder directly.
include sw/sw.mk

HYGIENE_DIR := $(BUILD_DIR)/top

# Every flop of the top starts from the seed's two-state values, as in the seed 1 run of
# dv/top/unit.mk
RANDOM_INIT_SEEDS := 2 3 4 5 6 7 8 9

define top_random_init_seed_test
TESTS += top_random_init_$(1)_s$(2)
test-top_random_init_$(1)_s$(2): $(SW_DIR)/isa_alu/isa_alu.hex
	@test -n "$$(strip $$(call sim_random_init,$(2),dor_dcls_top))" || \
	  { echo "FAILED: tools/tools.mk has no sim_random_init"; exit 1; }
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,$(2),+prog=$$< +test=random_init +max_cycles=400000 $$(call sim_random_init,$(2),dor_dcls_top),$(HYGIENE_DIR)/random_init_$(1)_s$(2))
endef
$(foreach b,large small,$(foreach seed,$(RANDOM_INIT_SEEDS),$(eval $(call top_random_init_seed_test,$(b),$(seed)))))

# A U-mode fetch from a PMP-denied ITCM word that holds an uncorrectable error: the instruction
# access fault is taken and nothing reaches the fault log
define top_pmp_fetch_test
TESTS += top_pmp_fetch_ue_$(1)
test-top_pmp_fetch_ue_$(1): $(SW_DIR)/pmp_fetch/pmp_fetch.hex
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +test=pmp_fetch_ue +max_cycles=200000,$(HYGIENE_DIR)/pmp_fetch_ue_$(1))
endef
$(foreach b,large small,$(eval $(call top_pmp_fetch_test,$(b))))

# Corrected errors of both TCMs rewritten in the same cycle: each is counted and logged once
define top_ce_pair_test
TESTS += top_tcm_ce_pair_$(1)
test-top_tcm_ce_pair_$(1): $(SW_DIR)/idle/idle.hex
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< +test=tcm_ce_pair +max_cycles=100000,$(HYGIENE_DIR)/tcm_ce_pair_$(1))
endef
$(foreach b,large small,$(eval $(call top_ce_pair_test,$(b))))
