# Use case 7: stuck-at fault simulation of the ALU, shifter, multiplier and divider netlists
# over the operands of the closed-loop control law. Not part of TESTS, run with make faultsim.
include sw/sw.mk

FAULTSIM_DIR    := $(BUILD_DIR)/faultsim
FAULTSIM_VENV   := $(FAULTSIM_DIR)/venv
FAULTSIM_PYTHON := $(FAULTSIM_VENV)/bin/python
FAULTSIM_TRACE  := $(FAULTSIM_DIR)/trace/operands.txt
FAULTSIM_NETS   := $(FAULTSIM_DIR)/synth/large
FAULTSIM_JOBS   ?= $(shell nproc)
KYUPY_VERSION   := 0.0.5
NUMBA_VERSION   := 0.68.1

.PHONY: faultsim faultsim-trace faultsim-netlists

$(FAULTSIM_PYTHON):
	python3 -m venv $(FAULTSIM_VENV)
	$(FAULTSIM_VENV)/bin/pip install --quiet kyupy==$(KYUPY_VERSION) numba==$(NUMBA_VERSION)

# Operands of every arithmetic operation that leaves EX in the main core, and of every divide
# started there
faultsim-trace: $(SW_DIR)/control_law/control_law.hex
	$(call sim_run,dv/faultsim/tb_trace_large.f,tb_dcls_top,1,+prog=$< +test=program +plant +max_cycles=800000 +fs_trace=$(FAULTSIM_TRACE),$(dir $(FAULTSIM_TRACE)))

# Netlists from the project's synthesis flow, in the large build at W = 32
faultsim-netlists:
	$(MAKE) --no-print-directory synth-dor_alu synth-dor_shifter synth-dor_mul synth-dor_div \
	  BUILD=large BUILD_DIR=$(FAULTSIM_DIR)

faultsim: $(FAULTSIM_PYTHON) faultsim-trace faultsim-netlists
	$(FAULTSIM_PYTHON) dv/faultsim/faultsim.py --liberty $(SYNTH_CELL_LIB) \
	  --alu $(FAULTSIM_NETS)/dor_alu/netlist.v --shift $(FAULTSIM_NETS)/dor_shifter/netlist.v \
	  --mul $(FAULTSIM_NETS)/dor_mul/netlist.v --div $(FAULTSIM_NETS)/dor_div/netlist.v \
	  --trace $(FAULTSIM_TRACE) --jobs $(FAULTSIM_JOBS) --report $(FAULTSIM_DIR)/report.txt
