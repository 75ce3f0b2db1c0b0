# Reference model: self-test on the ISA programs and the cross-check against QEMU
include sw/sw.mk

REF_DIR     := $(BUILD_DIR)/ref
REF_RUN     := $(REF_DIR)/dor_iss_run
REF_SOURCES := dv/ref/dor_iss.c dv/ref/dor_iss_run.c
HOST_CC     ?= gcc

$(REF_RUN): $(REF_SOURCES) dv/ref/dor_iss.h
	@mkdir -p $(dir $@)
	$(HOST_CC) -std=c99 -O2 -Wall -Wextra -Werror -o $@ $(REF_SOURCES)

# Every ISA and exception program must report a pass on the model, in both memory maps
TESTS += iss_isa
test-iss_isa: $(REF_RUN) $(foreach prog,$(SW_ASM_TESTS),$(SW_DIR)/$(prog)/$(prog).hex)
	@for prog in $(SW_ASM_TESTS); do \
	  for build in --large --small; do \
	    echo -n "$$prog $$build: "; \
	    $(REF_RUN) $$build --itcm $(SW_DIR)/$$prog/$$prog.hex || exit 1; \
	  done; \
	done; echo "TEST PASSED"

# The model through DPI-C, with every epoch rolled back once before it commits
TESTS += iss_rollback_mem iss_rollback_traps
test-iss_rollback_mem: $(SW_DIR)/isa_mem/isa_mem.hex
	$(call sim_run,dv/ref/tb_iss.f,tb_iss,1,+prog=$<,$(BUILD_DIR)/ref/rollback_mem)
test-iss_rollback_traps: $(SW_DIR)/exc_traps/exc_traps.hex
	$(call sim_run,dv/ref/tb_iss.f,tb_iss,1,+prog=$< +epoch=23,$(BUILD_DIR)/ref/rollback_traps)

# Cross-check against QEMU's riscv32 system emulator (Debian qemu-system-misc); not in CI
QEMU     ?= qemu-system-riscv32
QEMU_OFF := h s a f d v zawrs zfa zfh zfhmin zba zbb zbc zbs zicbom zicboz zicbop
QEMU_CPU := rv32$(subst $(eval) ,,$(foreach ext,$(QEMU_OFF),,$(ext)=false))

.PHONY: iss-check
iss-check: $(REF_RUN) $(foreach prog,$(SW_ASM_TESTS),$(SW_DIR)/qemu/$(prog).hex)
	@command -v $(QEMU) > /dev/null || { echo "FAILED: $(QEMU) is not installed"; exit 1; }
	@for prog in $(SW_ASM_TESTS); do \
	  $(REF_RUN) --qemu-map --itcm $(SW_DIR)/qemu/$$prog.hex \
	    --trace $(SW_DIR)/qemu/$$prog.iss.trace > /dev/null || { echo "FAILED: $$prog on the model"; exit 1; }; \
	  timeout 60 $(QEMU) -M virt -cpu $(QEMU_CPU) -bios none -kernel $(SW_DIR)/qemu/$$prog.elf \
	    -nographic -monitor none -serial none -accel tcg,one-insn-per-tb=on \
	    -d nochain,cpu -D $(SW_DIR)/qemu/$$prog.qemu.log || { echo "FAILED: $$prog on QEMU"; exit 1; }; \
	  echo -n "$$prog: "; \
	  python3 dv/ref/qemu_compare.py $(SW_DIR)/qemu/$$prog.iss.trace $(SW_DIR)/qemu/$$prog.qemu.log \
	    || exit 1; \
	done; echo "iss-check passed"
