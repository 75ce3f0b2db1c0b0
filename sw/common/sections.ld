/* Sections shared by the chip and cross-check images */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > ITCM

  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
    . = ALIGN(4);
  } > ITCM

  /* Data is copied from ITCM at start-up so that a reboot from ITCM starts clean */
  .data : {
    __data_start = .;
    *(.data .data.* .sdata .sdata.*)
    . = ALIGN(4);
    __data_end = .;
  } > DTCM AT > ITCM
  __data_load = LOADADDR(.data);

  .bss (NOLOAD) : {
    __bss_start = .;
    *(.bss .bss.* .sbss .sbss.* COMMON)
    . = ALIGN(4);
    __bss_end = .;
  } > DTCM

  __stack_top = ORIGIN(DTCM) + LENGTH(DTCM);
  __dtcm_start = ORIGIN(DTCM);
  __dtcm_end = ORIGIN(DTCM) + LENGTH(DTCM);
  __itcm_start = ORIGIN(ITCM);

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
