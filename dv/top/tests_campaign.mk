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
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +test=uc2 +flips=0 +stream_out=$(UC2_GOLDEN_TMP)/wheel.txt +ahb_out=$(UC2_GOLDEN_TMP)/ahb.txt +pwm_out=$(UC2_GOLDEN_TMP)/pwm.txt +max_cycles=300000,$(UC2_GOLDEN_TMP))
	@if [ "$(COV_STEP)" != plan ]; then \
	  mv $(UC2_GOLDEN_TMP)/ahb.txt $(UC2_DIR)/golden_ahb.txt && mv $(UC2_GOLDEN_TMP)/pwm.txt $(UC2_DIR)/golden_pwm.txt && \
	  mv $(UC2_GOLDEN_TMP)/wheel.txt $@; \
	fi
	@rm -rf $(UC2_GOLDEN_TMP)

# Flip populations from the elaborated design: the testbench's register table and the same list
# as text for the campaign script
FLOP_TABLE := dv/campaign/flops_large.tsv
.PHONY: flop-list
flop-list:
	python3 dv/campaign/flop_list.py --work $(BUILD_DIR)/campaign/flops --out $(UC2_FLOP_LIST) --table $(FLOP_TABLE)

TESTS += top_uc2_flop_list
test-top_uc2_flop_list:
	@mkdir -p $(BUILD_DIR)/campaign/check
	@python3 dv/campaign/flop_list.py --work $(BUILD_DIR)/campaign/check --out $(BUILD_DIR)/campaign/check/flops.svh \
	  --table $(BUILD_DIR)/campaign/check/flops.tsv
	@diff -q $(UC2_FLOP_LIST) $(BUILD_DIR)/campaign/check/flops.svh && diff -q $(FLOP_TABLE) $(BUILD_DIR)/campaign/check/flops.tsv || \
	  { echo "FAILED: $(UC2_FLOP_LIST) or $(FLOP_TABLE) does not match the design, run make flop-list"; exit 1; }

# Every register outside the cores has a stated protection (kind and reason per register)
TESTS += top_flop_protection
test-top_flop_protection:
	@python3 dv/campaign/protection.py --flops $(FLOP_TABLE) --table dv/campaign/protection.tsv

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

# Single upsets outside the cores that fired design assertions in the block campaign, each planted
# in the first control step. The wheel, AHB and gate streams must equal the fault-free run, every
# event must get the response of its class, and no design assertion may fire.
#   log_index_upset    bit 3 of the first copy of the fault log's write index (seed 74 flip 1);
#                      the log read back at the end must match the model's
#   sensor_rsp_upset   the valid bit of the sensor unit's register response (seed 76 flip 7), a
#                      response that no request asked for; the response is now triplicated, so
#                      the flip goes into one copy
UC2_GATES = +pwm_in=$(UC2_DIR)/golden_pwm.txt
$(eval $(call top_test,log_index_upset,large,control_short,uc2,$(UC2_ARGS) $(UC2_GATES) +uc2_flip0=769:safety:u_log.u_write_index.copy_a_q:3))
$(eval $(call top_test,sensor_rsp_upset,large,control_short,uc2,$(UC2_ARGS) $(UC2_GATES) +uc2_flip0=698:sensor:u_regs.u_reg_rsp.u_rsp.copy_a_q:33))
test-top_log_index_upset_large test-top_sensor_rsp_upset_large: $(UC2_DIR)/golden_wheel.txt

# The campaigns, outside CI. dv/campaign/campaign.py draws every flip of seed N from its own
# generator and passes them as plusargs, so a seed plans the same flips on any later testbench.
# The runs go JOBS at a time, and a run's result.json marks it finished, so a stopped campaign
# resumes where it was. Each campaign regenerates the flop list it draws from, where it has one.
#   campaign-uc1    arithmetic and register flips, 200 runs of ten on each build
#   campaign-uc2    every flop bit of both cores, 520 runs of ten flips, at least 5,000 flips
#   campaign-block  every flop bit outside the cores, weighted by bit, 80 runs of eight flips
#   campaign-sweep  every register outside the cores once, eight to a run, about 65 runs
#   campaign-uc6    the slew with one upset per 10,000 cycles, 30 runs on each build
# At the end of every run of uc2, block and sweep the testbench reads SYS.TMR_CORRECTIONS and
# SYS.TMR_STUCK. The script fails a run whose count differs from its flips of triplicated copies
# (dor_tmr_reg copies in the flop list) or whose TMR_STUCK is not clear.
# RUNS takes the last seed or FIRST:LAST, for example make campaign-block BLOCK_RUNS=3. The
# sweep takes all its runs when SWEEP_RUNS is empty, because their number follows the flop list.
JOBS ?= $(shell nproc)
CAMPAIGN_SCRIPT = python3 dv/campaign/campaign.py --build-dir $(BUILD_DIR) --jobs $(JOBS)

UC1_CAMPAIGN_RUNS   ?= 200
UC1_CAMPAIGN_BUILDS ?= large small
UC2_RUNS            ?= 520
UC2_MIN_FLIPS       ?= 5000
BLOCK_RUNS          ?= 80
BLOCK_MIN_FLIPS     ?= 500
SWEEP_RUNS          ?=
# A later pass of the sweep draws other bits and offsets and keeps its own folder
SWEEP_PASS          ?= 1
UC6_CAMPAIGN_RUNS   ?= 30
UC6_CAMPAIGN_BUILDS ?= large small
# +no_flops leaves the core flop upsets out of the use-case-6 runs, whose folder then takes its name
UC6_EXTRA           ?=

.PHONY: campaign-uc1 campaign-uc2 campaign-block campaign-sweep campaign-uc6 campaign-summary campaign-replay campaign-sim
campaign-uc1:
	$(CAMPAIGN_SCRIPT) run uc1 --runs $(UC1_CAMPAIGN_RUNS) --builds "$(UC1_CAMPAIGN_BUILDS)"

campaign-uc2:
	$(CAMPAIGN_SCRIPT) run uc2 --runs $(UC2_RUNS) --min-flips $(UC2_MIN_FLIPS)

campaign-block:
	$(CAMPAIGN_SCRIPT) run block --runs $(BLOCK_RUNS) --min-flips $(BLOCK_MIN_FLIPS)

campaign-sweep:
	$(CAMPAIGN_SCRIPT) run sweep --pass $(SWEEP_PASS) $(if $(SWEEP_RUNS),--runs $(SWEEP_RUNS))

campaign-uc6:
	$(CAMPAIGN_SCRIPT) run uc6 --runs $(UC6_CAMPAIGN_RUNS) --builds "$(UC6_CAMPAIGN_BUILDS)" --extra "$(UC6_EXTRA)"

# make campaign-summary CAMPAIGN=NAME prints the summary of the runs finished so far.
# One seed again, or with FLIP one flip of it alone (every wait of the run is kept), for example
# make campaign-replay CAMPAIGN=block SEED=16 FLIP=1; BUILD picks the build of uc1 and uc6
CAMPAIGN ?= block
BUILD    ?= large
campaign-replay:
	$(CAMPAIGN_SCRIPT) replay $(CAMPAIGN) --seed $(SEED) --build $(BUILD) $(if $(FLIP),--flip $(FLIP)) \
	  --extra "$(UC6_EXTRA)" --pass $(SWEEP_PASS)

# The summary of the runs already in a campaign's folders, for example while it runs
campaign_options = $(strip \
  $(if $(filter uc1,$(CAMPAIGN)),--runs $(UC1_CAMPAIGN_RUNS) --builds "$(UC1_CAMPAIGN_BUILDS)") \
  $(if $(filter uc2,$(CAMPAIGN)),--runs $(UC2_RUNS) --min-flips $(UC2_MIN_FLIPS)) \
  $(if $(filter block,$(CAMPAIGN)),--runs $(BLOCK_RUNS) --min-flips $(BLOCK_MIN_FLIPS)) \
  $(if $(filter sweep,$(CAMPAIGN)),--pass $(SWEEP_PASS) $(if $(SWEEP_RUNS),--runs $(SWEEP_RUNS))) \
  $(if $(filter uc6,$(CAMPAIGN)),--runs $(UC6_CAMPAIGN_RUNS) --builds "$(UC6_CAMPAIGN_BUILDS)" --extra "$(UC6_EXTRA)"))
campaign-summary:
	$(CAMPAIGN_SCRIPT) summary $(CAMPAIGN) $(campaign_options)

# One run for the campaign script, which names the file list, arguments and folder
campaign-sim:
	$(call sim_run,$(CAMPAIGN_FILELIST),tb_dcls_top,1,$(CAMPAIGN_ARGS),$(CAMPAIGN_RUN_DIR))
