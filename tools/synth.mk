# Synthesis (gatesyn), layout (laypnr under OpenROAD-flow-scripts) and equivalence (eqcheck)

include syn/units.mk

BUILD         ?= large
SYNTH_DIR     := $(BUILD_DIR)/synth/$(BUILD)
PNR_DIR       := $(BUILD_DIR)/pnr/$(BUILD)
EQUIV_DIR     := $(BUILD_DIR)/equiv/$(BUILD)
SYNTH_SDC     := syn/dor_dcls_top.sdc
SYNTH_THREADS ?= $(shell nproc)
PNR_CONFIG    := syn/orfs/config.mk
SYNTH_GROUPS  := syn/path_groups.txt
EQUIV_WALL_S  ?= 1200
EQUIV_THREADS ?= $(SYNTH_THREADS)

SYNTH_LIB_DIR  = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_CELL_LIB = $(SYNTH_LIB_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

.PHONY: synth synth-units pnr equiv equiv-routed

# $(call synth_run,TOP,OUTDIR,PARAMS,EXTRA WORDS)
# Writes netlist.v, timing.rpt (ten worst paths) and summary.txt into OUTDIR, and groups.txt
# (the worst path of each named group) when the words name a groups file.
define synth_run
	@mkdir -p $(2)
	@echo "synthesis of $(1) ($(BUILD) build)"
	@$(SYNTH) tools/synth.tcl top=$(1) filelist=rtl/dor_$(BUILD).f out=$(2) sdc=$(SYNTH_SDC) \
	  threads=$(SYNTH_THREADS) params='$(3)' $(4) > $(2)/synth.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -ne 0 ]; then \
	    grep -E '^(ERROR|Error)' $(2)/synth.log | head -n 10; tail -n 5 $(2)/synth.log; \
	    echo "FAILED: synthesis of $(1), log $(2)/synth.log"; exit 1; \
	  fi; \
	  sed -n 's/^Note: \[FLOW-04[02]\] /layout estimate: /p' $(2)/synth.log >> $(2)/summary.txt; \
	  cat $(2)/summary.txt
endef

synth:
	$(call synth_run,dor_dcls_top,$(SYNTH_DIR)/dor_dcls_top,,groups=$(SYNTH_GROUPS))
	$(call copy_check_run,dor_dcls_top,$(SYNTH_DIR)/dor_dcls_top)

# Copies of the triplicated registers and terms of the reset voters in the netlist, counted
# against the RTL as slang elaborates it with the sources that synthesis reads
# $(call copy_check_run,TOP,OUTDIR)
define copy_check_run
	@$(SLANG) -q -D SYNTHESIS -f rtl/dor_$(BUILD).f $(SRAM_MODEL_FILES) --top $(1) \
	  --ast-json $(2)/rtl_ast.json > $(2)/copy_check.log 2>&1 || \
	  { tail -n 20 $(2)/copy_check.log; echo "FAILED: elaboration for the copy check of $(1)"; exit 1; }
	@python3 syn/check_tmr.py --ast $(2)/rtl_ast.json --netlist $(2)/netlist.v \
	  $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) > $(2)/copy_check.txt 2>&1; \
	  rc=$$?; head -n 30 $(2)/copy_check.txt; \
	  if [ $$rc -ne 0 ]; then echo "FAILED: copy check of $(1), report $(2)/copy_check.txt"; exit 1; fi
endef

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

synth-%:
	$(call synth_run,$*,$(SYNTH_DIR)/$*,$(UNIT_PARAMS_$(BUILD)_$*))

# Layout, unit by unit, from a fresh netlist of the unit. Runs outside CI.
pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%: synth-%
	@command -v $(PNR) > /dev/null || { echo "missing tool: $(PNR)"; exit 1; }
	@mkdir -p $(PNR_DIR)/$*
	@echo "layout of $* ($(BUILD) build), log $(PNR_DIR)/$*/flow.log"
	@$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*) DESIGN_NAME=$* DOR_BUILD=$(BUILD) \
	  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$*/netlist.v) OPENROAD_EXE=$(shell command -v $(PNR)) \
	  NUM_CORES=$(SYNTH_THREADS) $(PNR_TARGET) > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_DIR)/$*/flow.log; echo "FAILED: layout of $*"; exit 1; }
	@sh syn/orfs/pnr_summary.sh $(PNR_DIR)/$* $* > $(PNR_DIR)/$*/summary.txt; \
	  rc=$$?; cat $(PNR_DIR)/$*/summary.txt; \
	  if [ $$rc -ne 0 ]; then echo "FAILED: timing or routing of $*, see $(PNR_DIR)/$*/summary.txt"; exit 1; fi

PNR_TARGET ?= finish

# Equivalence of a unit netlist with its RTL. eqcheck runs in the job folder with every
# input one folder below it: in/ref.v from the RTL, in/netlist.v, and in/stages when synthesis
# kept its inner stages as hints.
# $(call equiv_run,UNIT,JOBDIR)
define equiv_run
	@$(SYNTH) ref --top $(1) -f rtl/dor_$(BUILD).f $(foreach p,$(UNIT_PARAMS_$(BUILD)_$(1)),-G $(p)) \
	  $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
	  --findings $(2)/in/ref.findings -o $(2)/in/ref.v > $(2)/ref.log 2>&1 || \
	  { tail -n 20 $(2)/ref.log; echo "FAILED: reference of $(1)"; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(1)'"; \
	   echo "verilog_design2_top: '$(1)'"; \
	   echo "liberty_files: [$(subst $(synth_space),$(synth_comma) ,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))]"; \
	   echo "mode: replace"; \
	   if grep -qE '^(x|undriven|full_case|parallel_case)\b' $(2)/in/ref.findings; \
	   then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   if [ -d $(2)/in/stages ]; then echo "hints: ['in/stages']"; fi; \
	   echo "budget_wall_s: $(EQUIV_WALL_S)"; \
	   echo "threads: $(EQUIV_THREADS)"; \
	   echo "report_json: 'report.json'"; \
	 } > $(2)/job.yaml
	@cd $(2) && $(EQUIV) --config job.yaml > equiv.log 2>&1; \
	  rc=$$?; tail -n 1 equiv.log; \
	  if [ $$rc -ne 0 ]; then echo "FAILED: equivalence of $(1) (exit $$rc), log $(2)/equiv.log"; exit 1; fi; \
	  echo "equivalence of $(1): proved"
endef

synth_comma := ,
synth_space := $(subst ,, )
SYNTH_MACROS := RM_IHPSG13_1P_8192x32_c4 RM_IHPSG13_1P_4096x8_c3_bm_bist
SYNTH_LIBS    = $(SYNTH_CELL_LIB) \
                $(foreach m,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)

# Synthesized netlist
equiv: $(addprefix equiv-,$(EQUIV_UNITS))

equiv-%:
	@rm -rf $(EQUIV_DIR)/$*
	@mkdir -p $(EQUIV_DIR)/$*/in
	$(call synth_run,$*,$(EQUIV_DIR)/$*/in,$(UNIT_PARAMS_$(BUILD)_$*),stages=$(EQUIV_DIR)/$*/in/stages)
	$(call equiv_run,$*,$(EQUIV_DIR)/$*)

# Routed netlist of a unit that make pnr has laid out
equiv-routed: $(addprefix equiv-routed-,$(PNR_UNITS))

equiv-routed-%:
	@test -f $(PNR_DIR)/$*/results/ihp-sg13g2/$*/base/6_final.v || \
	  { echo "FAILED: no routed netlist of $*, run make pnr-$* first"; exit 1; }
	@rm -rf $(EQUIV_DIR)/routed/$*
	@mkdir -p $(EQUIV_DIR)/routed/$*/in
	@cp $(PNR_DIR)/$*/results/ihp-sg13g2/$*/base/6_final.v $(EQUIV_DIR)/routed/$*/in/netlist.v
	$(call equiv_run,$*,$(EQUIV_DIR)/routed/$*)
