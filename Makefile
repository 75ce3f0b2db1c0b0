# Doric-DCLS build and test entry points
BUILD_DIR ?= build
BUILDS    := large small
SEED      ?= 1

include tools/tools.mk
include tools/synth.mk

VERILATOR ?= verilator
SLANG     ?= slang
LINT_WAIVERS := rtl/lint_waivers.vlt

TESTS :=
KNOWN_FAILURES :=
# Test lists after the unit files, whose macros they call
include $(sort $(wildcard dv/*/unit.mk)) $(sort $(wildcard dv/top/tests_*.mk))

# Failing tests kept in the suite; each stands in the README's known issues with its reason
# top_fetch_skip_upset_small: one flip of the fetch unit's skip flag in the small build's only
# core takes a wrong path that raises no event and still services the watchdog; the slew ends
# 0.164 degree from the fault-free run, over the 0.01 allowed
KNOWN_FAILURES += top_fetch_skip_upset_small
# top_fetch_pc_upset_small: one flip of the fetch PC in the small build's only core sends the
# program down another path with no event and no watchdog expiry (campaign-uc6 seed 16)
KNOWN_FAILURES += top_fetch_pc_upset_small

.PHONY: all lint test elab model formal mutants format clean lint-mutant $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/dor_$*.f --top-module dor_dcls_top
	$(SLANG) -f rtl/dor_$*.f --top dor_dcls_top

elab: $(addprefix elab-,$(BUILDS))

# Synthesis reads the SRAM macros in place of their behavioural model
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@{ grep -h '^+define' rtl/dor_$*.f || true; grep -v 'dor_sram_model' rtl/dor_large.f; } \
	  > $(BUILD_DIR)/elab/$*.f
	$(call elab_run,$(BUILD_DIR)/elab/$*.f,dor_dcls_top,$(BUILD_DIR)/elab/$*.log)

# Every test runs as test-NAME; the runner counts passes and failures and
# excuses only the failures listed in KNOWN_FAILURES.
# The test programs are built once up front, so parallel tests never write the same image
test:
	@mkdir -p $(BUILD_DIR)
	@$(MAKE) -s --no-print-directory sw
	@TESTS="$(TESTS)" KNOWN_FAILURES="$(KNOWN_FAILURES)" BUILD_DIR=$(BUILD_DIR) \
	  bash dv/run_tests.sh

# Parse-only check of a planted-bug copy: a mutant that fails here does not build
lint-mutant:
	$(SLANG) -q -f rtl/dor_large.f --top dor_dcls_top

model:
	$(MAKE) -C model

formal:
	$(MAKE) -C formal

# Planted bugs of the units whose own tests pass. Survivors proved equivalent to the original
# and waived survivors are listed, each with its reason, in dv/mutants/README.rst.
MUTANT_UNITS      ?= pkg core mem epoch recovery bus safety sensor actuator
MUTANT_EQUIVALENT ?= M05 M23
MUTANT_WAIVED     ?=
mutants:
	@MUTANT_UNITS="$(MUTANT_UNITS)" MUTANT_EQUIVALENT="$(MUTANT_EQUIVALENT)" \
	  MUTANT_WAIVED="$(MUTANT_WAIVED)" BUILD_DIR=$(BUILD_DIR) bash dv/mutants/run.sh

format:
	verible-verilog-format --flagfile=rtl/verible_format.flags --inplace $(wildcard rtl/*/*.sv)

clean:
	rm -rf $(BUILD_DIR)
