# Use case 2: flops flipped during the control law of the large build
#
# A fault-free run writes the wheel and AHB streams, and every run with flips must reproduce
# them and match the reference model. The file names its own folders and rules.
include sw/sw.mk

UC2_DIR       := $(BUILD_DIR)/top/uc2_large
UC2_PROGRAM   := $(SW_DIR)/control_short/control_short.hex
UC2_ARGS       = +test=uc2 +stream_in=$(UC2_DIR)/golden_wheel.txt +ahb_in=$(UC2_DIR)/golden_ahb.txt +max_cycles=300000
UC2_FLOP_LIST := dv/tb/tb_uc2_flops.svh

# Parallel tests may all want the fault-free streams, so each writes its own copy and moves it in
UC2_GOLDEN_TMP := $(UC2_DIR)/golden.$(shell echo $$PPID)
$(UC2_DIR)/golden_wheel.txt: $(UC2_PROGRAM) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +test=uc2 +flips=0 +stream_out=$(UC2_GOLDEN_TMP)/wheel.txt +ahb_out=$(UC2_GOLDEN_TMP)/ahb.txt +max_cycles=300000,$(UC2_GOLDEN_TMP))
	@if [ "$(COV_STEP)" != plan ]; then \
	  mv $(UC2_GOLDEN_TMP)/ahb.txt $(UC2_DIR)/golden_ahb.txt && mv $(UC2_GOLDEN_TMP)/wheel.txt $@; \
	fi
	@rm -rf $(UC2_GOLDEN_TMP)

# Flip populations from the elaborated design
.PHONY: flop-list
flop-list:
	python3 dv/campaign/flop_list.py --work $(BUILD_DIR)/campaign/flops --out $(UC2_FLOP_LIST)

TESTS += top_uc2_flop_list
test-top_uc2_flop_list:
	@mkdir -p $(BUILD_DIR)/campaign/check
	@python3 dv/campaign/flop_list.py --work $(BUILD_DIR)/campaign/check --out $(BUILD_DIR)/campaign/check/flops.svh
	@diff -q $(UC2_FLOP_LIST) $(BUILD_DIR)/campaign/check/flops.svh || \
	  { echo "FAILED: $(UC2_FLOP_LIST) does not match the design, run make flop-list"; exit 1; }

# CI: eight flips of the whole core population, and the five seeds that escaped with the earlier
# hand-picked list, replayed on that list
TESTS += top_uc2_large
test-top_uc2_large: $(UC2_PROGRAM) $(UC2_DIR)/golden_wheel.txt
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +flips=8 $(UC2_ARGS),$(UC2_DIR)/ci)

UC2_LEGACY_SEEDS := 36 72 145 49 95
define uc2_legacy_test
TESTS += top_uc2_legacy$(1)_large
test-top_uc2_legacy$(1)_large: $(UC2_PROGRAM) $(UC2_DIR)/golden_wheel.txt
	$$(call sim_run,dv/top/tb_large.f,tb_dcls_top,$(1),+prog=$(UC2_PROGRAM) +flips=10 +uc2_population=legacy $(UC2_ARGS),$(UC2_DIR)/legacy_$(1))
endef
$(foreach seed,$(UC2_LEGACY_SEEDS),$(eval $(call uc2_legacy_test,$(seed))))

# The campaigns, outside CI. campaign-uc2 draws from every flop bit of both cores, run N on
# seed N with ten flips; UC2_POPULATION=legacy replays the earlier list. campaign-block draws
# from the control flops outside the cores that decide what leaves the block, eight flips a run.
UC2_POPULATION ?= core
UC2_RUNS       ?= 520
UC2_MIN_FLIPS  ?= 5000
BLOCK_RUNS     ?= 80
BLOCK_MIN_FLIPS ?= 500

UC2_CAMPAIGN_DIR   := $(BUILD_DIR)/top/uc2_campaign
BLOCK_CAMPAIGN_DIR := $(BUILD_DIR)/top/block_campaign

define uc2_campaign_run
.PHONY: uc2-run-$(1)
uc2-run-$(1): $(UC2_PROGRAM) $(UC2_DIR)/golden_wheel.txt
	$$(call sim_run,dv/top/tb_large.f,tb_dcls_top,$(1),+prog=$(UC2_PROGRAM) +flips=10 +uc2_population=$(UC2_POPULATION) $(UC2_ARGS),$(UC2_CAMPAIGN_DIR)/run_$(1))
endef
$(foreach run,$(shell seq 1 $(UC2_RUNS)),$(eval $(call uc2_campaign_run,$(run))))

define block_campaign_run
.PHONY: block-run-$(1)
block-run-$(1): $(UC2_PROGRAM) $(UC2_DIR)/golden_wheel.txt
	$$(call sim_run,dv/top/tb_large.f,tb_dcls_top,$(1),+prog=$(UC2_PROGRAM) +flips=8 +uc2_population=block $(UC2_ARGS),$(BLOCK_CAMPAIGN_DIR)/run_$(1))
endef
$(foreach run,$(shell seq 1 $(BLOCK_RUNS)),$(eval $(call block_campaign_run,$(run))))

# Failing runs do not stop the others; the summary fails on any failed run, escape or missed target
.PHONY: campaign-uc2 campaign-block uc2-campaign-runs block-campaign-runs
uc2-campaign-runs: $(addprefix uc2-run-,$(shell seq 1 $(UC2_RUNS)))
block-campaign-runs: $(addprefix block-run-,$(shell seq 1 $(BLOCK_RUNS)))

campaign-uc2:
	@rm -rf $(UC2_CAMPAIGN_DIR)
	-@$(MAKE) --no-print-directory -k uc2-campaign-runs > /dev/null 2>&1
	python3 dv/campaign/uc2_summary.py --dir $(UC2_CAMPAIGN_DIR) --seeds 1:$(UC2_RUNS) \
	  --population $(UC2_POPULATION) --min-flips $(UC2_MIN_FLIPS)

campaign-block:
	@rm -rf $(BLOCK_CAMPAIGN_DIR)
	-@$(MAKE) --no-print-directory -k block-campaign-runs > /dev/null 2>&1
	python3 dv/campaign/uc2_summary.py --dir $(BLOCK_CAMPAIGN_DIR) --seeds 1:$(BLOCK_RUNS) \
	  --population block --min-flips $(BLOCK_MIN_FLIPS)

# One flip of a campaign run replayed alone: every draw and wait of the run is kept and only
# flip FLIP is applied, for example make uc2-replay POPULATION=block SEED=16 FLIP=1
POPULATION ?= core
.PHONY: uc2-replay
uc2-replay: $(UC2_PROGRAM) $(UC2_DIR)/golden_wheel.txt
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,$(SEED),+prog=$(UC2_PROGRAM) +flips=$(shell echo $$(($(FLIP) + 1))) +uc2_population=$(POPULATION) +uc2_only=$(FLIP) $(UC2_ARGS),$(BUILD_DIR)/top/uc2_replay/$(POPULATION)_$(SEED)_$(FLIP))
