# Use case 6: the slew of the control law against the plant with one upset per 10,000 cycles on
# average. A fault-free run of each build writes its end attitude, and every run with upsets
# must end within 0.01 degree of it. The program runs the watchdog and resumes the slew after a
# core reset, as a flight program would. The CI runs take the upsets of one campaign seed,
# which the campaign script prints at test time, so they run what make campaign-uc6 runs for it.
# This file is read ahead of dv/top/unit.mk, so it sets up what it needs itself
include sw/sw.mk
UC6_DIR := $(BUILD_DIR)/top
UC6_BUILDS := large small
UC6_PROGRAM := $(SW_DIR)/control_slew/control_slew.hex
UC6_ARGS := +test=loop +plant +max_cycles=800000
UC6_SEED := 1

define top_uc6_test
$(UC6_DIR)/uc6_$(1)/golden.txt: $(UC6_PROGRAM)
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< $(UC6_ARGS) +fault_free +attitude_out=$$@,$(UC6_DIR)/uc6_$(1)/golden)

TESTS += top_uc6_$(1)
test-top_uc6_$(1): $(UC6_PROGRAM) $(UC6_DIR)/uc6_$(1)/golden.txt
	@mkdir -p $(UC6_DIR)/uc6_$(1)/ci
	@python3 dv/campaign/campaign.py plan uc6 --seed $(UC6_SEED) --build $(1) > $(UC6_DIR)/uc6_$(1)/ci/plan.txt
	$$(call sim_run,dv/top/tb_$(1).f,tb_dcls_top,1,+prog=$$< $(UC6_ARGS) +attitude_in=$(UC6_DIR)/uc6_$(1)/golden.txt +uc6_plan=$(UC6_DIR)/uc6_$(1)/ci/plan.txt,$(UC6_DIR)/uc6_$(1)/ci)
endef
$(foreach b,$(UC6_BUILDS),$(eval $(call top_uc6_test,$(b))))

# A flip of bit 0 of the checker's x24, which holds the timer's tick-count address in the
# program's main loop, stops the program with no error event (campaign run 5, large build). Retry
# or rollback must recover it, with no watchdog expiry or core reset.
TESTS += top_uc6_reg_hang_large
test-top_uc6_reg_hang_large: $(UC6_PROGRAM) $(UC6_DIR)/uc6_large/golden.txt
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$(UC6_PROGRAM) $(UC6_ARGS) +attitude_in=$(UC6_DIR)/uc6_large/golden.txt +uc6_recover +uc6_upset0=371917:checker:x24:0,$(UC6_DIR)/uc6_reg_hang_large)

# Core control upsets in the small build, whose only detector is the watchdog (campaign seed 2).
# +uc6_watchdog_only lets the program run a wrong path from the upset until the watchdog's core
# reset, with at most one expiry and no safe mode, and then bounds nothing but the streams after
# the reboot. A flip of bit 1 of rsp_count_q raises no event and ends 0.106 degree off, which the
# small build's requirements allow.
TESTS += top_core_rsp_count_upset_small
test-top_core_rsp_count_upset_small: $(UC6_PROGRAM) $(UC6_DIR)/uc6_small/golden.txt
	$(call sim_run,dv/top/tb_small.f,tb_dcls_top,1,+prog=$(UC6_PROGRAM) $(UC6_ARGS) +attitude_in=$(UC6_DIR)/uc6_small/golden.txt +uc6_watchdog_only +uc6_upset0=400354:main:rsp_count_q:1,$(UC6_DIR)/core_rsp_count_upset_small)

# A flip of the fetch unit's skip flag in the small build's only core (the draw of the testbench
# before the CI runs took the campaign's plan, upset 5 of its small-build run) makes the core
# skip an instruction. No event is raised and the watchdog never expires, because the wrong
# path still services it, so the slew ends 0.164 degree from the fault-free run. The small
# build's requirements cover its control logic by the watchdog alone. The test holds the use-case-6 bound and fails.
TESTS += top_fetch_skip_upset_small
test-top_fetch_skip_upset_small: $(UC6_PROGRAM) $(UC6_DIR)/uc6_small/golden.txt
	$(call sim_run,dv/top/tb_small.f,tb_dcls_top,1,+prog=$(UC6_PROGRAM) $(UC6_ARGS) +attitude_in=$(UC6_DIR)/uc6_small/golden.txt +uc6_upset0=70324:main:u_fetch.skip_q:0,$(UC6_DIR)/fetch_skip_upset_small)

# Bit 9 of the small build's fetch PC (campaign-uc6 seed 16, upset 3 at cycle 46,046). The core
# fetches from 0x0e0 where 0x2e0 was due, the verified stream leaves the reference model, and no
# event or watchdog expiry follows. The test holds the run to the model and fails on the design.
TESTS += top_fetch_pc_upset_small
test-top_fetch_pc_upset_small: $(UC6_PROGRAM) $(UC6_DIR)/uc6_small/golden.txt
	$(call sim_run,dv/top/tb_small.f,tb_dcls_top,1,+prog=$(UC6_PROGRAM) $(UC6_ARGS) +attitude_in=$(UC6_DIR)/uc6_small/golden.txt +uc6_upset0=46046:main:u_fetch.pc_q:9,$(UC6_DIR)/fetch_pc_upset_small)

# A flip of bit 6 of the main core's tag_q (campaign seed 2) moves the tags of the verified
# stream. In the small build the epoch unit's tag-order check raises ERR_LOCKSTEP and the
# rollback recovers, with no watchdog expiry or core reset. In the large build the comparator
# reports the moved tag first.
TESTS += top_core_tag_upset_small top_core_tag_upset_large
test-top_core_tag_upset_small: $(UC6_PROGRAM) $(UC6_DIR)/uc6_small/golden.txt
	$(call sim_run,dv/top/tb_small.f,tb_dcls_top,1,+prog=$(UC6_PROGRAM) $(UC6_ARGS) +attitude_in=$(UC6_DIR)/uc6_small/golden.txt +uc6_recover +uc6_first_lockstep=order +uc6_upset0=570181:main:tag_q:6,$(UC6_DIR)/core_tag_upset_small)

test-top_core_tag_upset_large: $(UC6_PROGRAM) $(UC6_DIR)/uc6_large/golden.txt
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$(UC6_PROGRAM) $(UC6_ARGS) +attitude_in=$(UC6_DIR)/uc6_large/golden.txt +uc6_recover +uc6_first_lockstep=compare +uc6_upset0=570181:main:tag_q:6,$(UC6_DIR)/core_tag_upset_large)

# The campaign is in dv/top/tests_campaign.mk
