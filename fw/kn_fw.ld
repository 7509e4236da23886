/* Engine memory map */
OUTPUT_ARCH(riscv)
ENTRY(kn_entry_default)

MEMORY
{
  imem (rx) : ORIGIN = 0x00000000, LENGTH = 8K
  dmem (rw) : ORIGIN = 0x00000000, LENGTH = 2K
}

/* Keep room below sp (0x800 at dispatch) for the stack. */
kn_stack_bytes = 256;

SECTIONS
{
  .text : {
    KEEP(*(.text.crt0))
    KEEP(*(.text.entry))
    *(.text .text.*)
  } > imem

  /* dmem is a separate space from imem, so its image is placed at its own load address. */
  .dmem : AT(0x10000000) {
    *(.rodata .rodata.* .srodata .srodata.*)
    *(.data .data.* .sdata .sdata.*)
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } > dmem

  .kn_dispatch 0x20000000 : AT(0x20000000) {
    KEEP(*(.kn_dispatch))
  }

  .kn_expect 0x20001000 : AT(0x20001000) {
    KEEP(*(.kn_expect))
  }

  ASSERT(SIZEOF(.dmem) <= LENGTH(dmem) - kn_stack_bytes, "dmem image leaves no room for the stack")

  /DISCARD/ : {
    *(.comment .note .note.* .riscv.attributes .eh_frame)
  }
}
