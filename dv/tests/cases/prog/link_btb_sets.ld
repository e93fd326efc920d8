OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 2M
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text.trap)
    *(.text .text.*)
  } > ram

  .rodata : ALIGN(8) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram

  .data : ALIGN(4096) {
    *(.data .data.* .sdata .sdata.*)
  } > ram

  .bss (NOLOAD) : ALIGN(4096) {
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } > ram

  /* Blocks placed by .org from here, k * 0x4040 past 0x80000000 */
  .btb_sets 0x80004000 : {
    *(.btb_sets)
  } > ram

  /* The stack sits below the exit device page */
  stack_top = 0x801fe000;

  .tohost 0x801ff000 (NOLOAD) : {
    *(.tohost)
  } > ram

  /DISCARD/ : {
    *(.comment .note .note.* .riscv.attributes)
  }
}
