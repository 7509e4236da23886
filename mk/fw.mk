# Firmware images

BUILD_DIR ?= build
RISCV_PREFIX ?= riscv64-unknown-elf-
FW_CC := $(RISCV_PREFIX)gcc
FW_OBJCOPY := $(RISCV_PREFIX)objcopy
FW_OBJDUMP := $(RISCV_PREFIX)objdump
FW_ARCH := -march=rv32im -mabi=ilp32
FW_CFLAGS := $(FW_ARCH) -O2 -nostdlib -ffreestanding -Wall -Wextra -Werror -Ifw/include
FW_LDFLAGS := $(FW_ARCH) -nostdlib -Wl,-T,fw/kn_fw.ld -Wl,--no-warn-rwx-segments
FW_DIR := $(BUILD_DIR)/fw
FW_APPS := ipv4_fwd srtcm firewall
FW_HEADERS := $(wildcard fw/include/*.h)
FW_IMAGES := $(foreach app,$(FW_APPS),$(addprefix $(FW_DIR)/$(app),.elf .imem.bin .dmem.bin \
               .dispatch.bin .imem.hex .dmem.hex .dispatch.hex .lst))

.PHONY: fw
.PRECIOUS: $(FW_DIR)/%.elf
fw: $(FW_IMAGES)

$(FW_DIR)/%.elf: fw/apps/%.c fw/crt0.S fw/kn_fw.ld $(FW_HEADERS)
	@mkdir -p $(@D)
	$(FW_CC) $(FW_CFLAGS) $(FW_LDFLAGS) fw/crt0.S $< -o $@.$$$$ && mv -f $@.$$$$ $@

# Cut one memory image out of an ELF. Outputs are renamed into place because the engine
# tests can build them from two make processes at once.
$(FW_DIR)/%.imem.bin: $(FW_DIR)/%.elf
	$(FW_OBJCOPY) -O binary -j .text $< $@.$$$$ && mv -f $@.$$$$ $@

$(FW_DIR)/%.dmem.bin: $(FW_DIR)/%.elf
	$(FW_OBJCOPY) -O binary -j .dmem $< $@.$$$$ && mv -f $@.$$$$ $@

$(FW_DIR)/%.dispatch.bin: $(FW_DIR)/%.elf
	$(FW_OBJCOPY) -O binary -j .kn_dispatch $< $@.$$$$ && mv -f $@.$$$$ $@

$(FW_DIR)/%.hex: $(FW_DIR)/%.bin
	od -An -v -tx4 -w4 $< | tr -d ' ' > $@.$$$$ && mv -f $@.$$$$ $@

$(FW_DIR)/%.lst: $(FW_DIR)/%.elf
	$(FW_OBJDUMP) -d $< > $@.$$$$ && mv -f $@.$$$$ $@
