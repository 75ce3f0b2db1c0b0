# Commands of the simulator, synthesis, layout and equivalence tools.
# Everything else in the project calls them through these variables.

SIM        ?= poppy
SYNTH      ?= gatesyn
PNR        ?= laypnr
EQUIV      ?= eqcheck

SIM_FLAGS  ?= --timescale 1ns/1ps

# A run that shares the cores with other runs (SIM_SHARED set, as the test and mutant runners
# do) compiles and simulates on one thread. The simulator's own threads only add overhead when
# every core already runs a test of its own.
SIM_SHARED_FLAGS ?= --threads 1 --build-threads 1
sim_flags = $(SIM_FLAGS) $(if $(SIM_SHARED),$(SIM_SHARED_FLAGS))

# $(call sim_run,FILELIST,TOP,SEED,ARGS,WORKDIR)
# Passes when the run exits 0 and the testbench printed its pass line.
define sim_run
	@mkdir -p $(5)
	@$(SIM) sim $(sim_flags) -f $(1) --top $(2) --seed $(3) $(4) > $(5)/sim.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TEST PASSED' $(5)/sim.log; then \
	    tail -n 30 $(5)/sim.log; echo "FAILED: $(2) seed $(3) (exit $$rc), log $(5)/sim.log"; exit 1; \
	  fi
endef

# Gate-level runs take the kit's cell models without their timing
SIM_GATE_FLAGS ?= -nospecify

# $(call gate_sim_run,FILELIST,TOP,SEED,ARGS,WORKDIR)
gate_sim_run = $(call sim_run,$(1),$(2),$(3),$(SIM_GATE_FLAGS) $(4),$(5))

# $(call sim_lint,FILELIST,TOP): parse and elaborate only
define sim_lint
	$(SIM) sim $(sim_flags) --lint-only -f $(1) --top $(2)
endef

# Structural checks of the synthesis front end: latches, loops, undriven and
# multiply driven nets. SRAM macro models are trusted black boxes.
ELAB_FLAGS ?= --rules chip --no-latches
SRAM_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_MODEL_FILES := $(foreach model,RM_IHPSG13_1P_core_behavioral_bm_bist RM_IHPSG13_1P_core_behavioral \
                      RM_IHPSG13_1P_8192x32_c4 RM_IHPSG13_1P_4096x8_c3_bm_bist,$(SRAM_MODELS)/$(model).v)
ELAB_OURS  ?= $(addprefix --ours ,$(SRAM_MODEL_FILES))

elab_space := $(subst ,, )

# Indexes that can pass the end of their array or vector: SV-276 a read (x in simulation, any
# value in the netlist), SV-254 a write, SV-250 a constant index or one always out of range.
# The write findings are told only with --cases, so every run writes that list too. With it the
# log also warns of the timing checks in the trusted macro models, which the tail leaves out.
ELAB_INDEX_CODES ?= SV-250 SV-254 SV-276

# $(call elab_run,FILELIST,TOP,LOG)
define elab_run
	@test -n "$(PDK_ROOT)" || { echo "FAILED: PDK_ROOT is not set, the SRAM macro models are needed"; exit 1; }
	@mkdir -p $(dir $(3))
	@$(SYNTH) lint --top $(2) $(ELAB_FLAGS) $(ELAB_OURS) --cases $(basename $(3)).cases -f $(1) > $(3) 2>&1; \
	  rc=$$?; grep -v -F '$(SRAM_MODELS)/' $(3) | tail -n 20; \
	  if [ $$rc -ne 0 ]; then echo "FAILED: elaboration of $(2), log $(3)"; exit 1; fi; \
	  if grep -E '\[($(subst $(elab_space),|,$(strip $(ELAB_INDEX_CODES))))\]' $(3); then \
	    echo "FAILED: elaboration of $(2) has an index that can pass the end of its array, log $(3)"; exit 1; \
	  fi
endef

.PHONY: tools-check
tools-check:
	@for tool in $(SIM) $(SYNTH); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# $(call sim_random_init,SEED,MODULE): start MODULE's state from random two-state values
sim_random_init = --two-state=random:$(1) --two-state-module $(2)
