# Gate-level simulation of the synthesized top, outside CI: make gate-sim after make synth
GATE_DIR     := $(BUILD_DIR)/gate/$(BUILD)
GATE_NETLIST ?= $(SYNTH_DIR)/dor_dcls_top/netlist.v
GATE_KIT     := $(PDK_ROOT)/ihp-sg13g2/libs.ref

# The kit's cell and SRAM models in their functional form; the cells' primitives are read first
GATE_MODELS = $(GATE_KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
              $(foreach m,$(SYNTH_MACROS),$(GATE_KIT)/sg13g2_sram/verilog/$(m).v) \
              $(GATE_KIT)/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral.v \
              $(GATE_KIT)/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v

GATE_TESTS := safe_frame $(SW_ASM_TESTS)

.PHONY: gate-sim $(addprefix gate-,$(GATE_TESTS))
gate-sim: $(addprefix gate-,$(GATE_TESTS))

$(GATE_DIR)/files.f: $(GATE_NETLIST) dv/gate/tb_gate_top.f dv/gate/unit.mk
	@test -n "$(PDK_ROOT)" || { echo "FAILED: PDK_ROOT is not set, the cell models are needed"; exit 1; }
	@mkdir -p $(dir $@)
	@{ $(if $(filter small,$(BUILD)),echo +define+DOR_BUILD_SMALL;) echo +define+FUNCTIONAL; \
	   echo $(GATE_KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v; \
	   for model in $(GATE_MODELS); do echo "-v $$model"; done; \
	   echo $(GATE_NETLIST); cat dv/gate/tb_gate_top.f; } > $@

$(GATE_NETLIST):
	$(MAKE) synth BUILD=$(BUILD)

# $(call gate_test,NAME,PROGRAM,ARGS)
define gate_test
gate-$(1): $(GATE_DIR)/files.f $(SW_DIR)/$(2)/$(2).hex
	$$(call gate_sim_run,$(GATE_DIR)/files.f,tb_gate_top,1,+prog=$(SW_DIR)/$(2)/$(2).hex $(3),$(GATE_DIR)/$(1))
endef

# A safe-mode request while a wheel frame is on the line, and the self-checking ISA programs
$(eval $(call gate_test,safe_frame,safe_frame,+test=safe_frame +max_cycles=200000))
$(foreach prog,$(SW_ASM_TESTS),$(eval $(call gate_test,$(prog),$(prog),+test=program +max_cycles=200000)))

# Parse check of the gate-level testbench in CI, without synthesis: the RTL top stands in for the
# netlist, whose ports are the same
.PHONY: gate-lint
gate-lint:
	@mkdir -p $(BUILD_DIR)/gate
	@for b in large small; do \
	  { grep -h '^+define' rtl/dor_$$b.f || true; grep -v -e '^+define' -e '^rtl/pkg/dor_pkg.sv$$' -e '^rtl/pkg/dor_build_pkg.sv$$' rtl/dor_large.f; \
	    cat dv/gate/tb_gate_top.f; } > $(BUILD_DIR)/gate/lint_$$b.f; \
	  $(SLANG) -q --timescale 1ns/1ps -Wno-port-coercion -f $(BUILD_DIR)/gate/lint_$$b.f --top tb_gate_top || exit 1; \
	done
