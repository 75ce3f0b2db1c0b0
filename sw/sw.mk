# Bare-metal programs: build/sw/NAME/NAME.elf and its ITCM image NAME.hex
ifndef SW_MK_INCLUDED
SW_MK_INCLUDED := 1

RV_PREFIX  ?= riscv64-unknown-elf-
RV_CC      := $(RV_PREFIX)gcc
RV_OBJCOPY := $(RV_PREFIX)objcopy
RV_ARCH    := -march=rv32imc_zicsr_zifencei -mabi=ilp32
RV_CFLAGS  := $(RV_ARCH) -O2 -g -ffreestanding -fno-builtin -nostdlib -nostartfiles \
              -mno-relax -msmall-data-limit=0 -Wall -Wextra -Isw/include -Isw/common -Isw/tests
RV_LDFLAGS := -Wl,--no-relax -Wl,--no-warn-rwx-segments -Wl,-Lsw/common -Wl,--gc-sections -lgcc

SW_DIR := $(BUILD_DIR)/sw

# Assembly tests run on every model; C programs need the devices
SW_ASM_TESTS := isa_alu isa_muldiv isa_branch isa_mem isa_rvc exc_traps
SW_C_PROGS   := $(sort $(notdir $(wildcard sw/app/*)))
SW_PROGRAMS  := $(SW_ASM_TESTS) $(SW_C_PROGS)

SW_COMMON_SRC := sw/common/crt0.S sw/common/dor_rt.c
SW_DEPS := $(wildcard sw/common/*) $(wildcard sw/app/control_law/*.c) $(wildcard sw/app/uc3_worst/*.c) $(wildcard sw/include/*.h) sw/tests/dor_test.h sw/sw.mk

sw_sources = $(SW_COMMON_SRC) $(if $(filter $(1),$(SW_ASM_TESTS)),sw/tests/$(1).S,$(wildcard sw/app/$(1)/*.c))

define sw_program
$(SW_DIR)/$(1)/$(1).elf: $(call sw_sources,$(1)) $(SW_DEPS)
	@mkdir -p $$(dir $$@)
	$(RV_CC) $(RV_CFLAGS) -Tsw/common/link.ld -o $$@.tmp $(call sw_sources,$(1)) $(RV_LDFLAGS)
	@mv $$@.tmp $$@

$(SW_DIR)/qemu/$(1).elf: $(call sw_sources,$(1)) $(SW_DEPS)
	@mkdir -p $$(dir $$@)
	$(RV_CC) $(RV_CFLAGS) -DDOR_QEMU -Tsw/common/link_qemu.ld -o $$@ $(call sw_sources,$(1)) $(RV_LDFLAGS)
endef
$(foreach prog,$(SW_PROGRAMS),$(eval $(call sw_program,$(prog))))

# One little-endian word per line for the loaders
%.hex: %.elf
	$(RV_OBJCOPY) -O binary $< $*.bin.tmp
	@truncate -s %4 $*.bin.tmp
	@od -An -v -tx4 -w4 $*.bin.tmp | tr -d ' ' > $@.tmp
	@mv $*.bin.tmp $*.bin
	@mv $@.tmp $@

.PHONY: sw
sw: $(foreach prog,$(SW_PROGRAMS),$(SW_DIR)/$(prog)/$(prog).hex)

endif
