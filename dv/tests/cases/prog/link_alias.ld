OUTPUT_ARCH(riscv)
ENTRY(_start)

/* The second range holds the copy that aliases code in the first */
MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 2M
  ram_alias (rwx) : ORIGIN = 0xc0400000, LENGTH = 1M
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

  /* Starts that differ only in bits 30 and 22 */
  .alias_a 0x80010000 : {
    *(.alias_a)
  } > ram

  .alias_b 0xc0410000 : {
    *(.alias_b)
  } > ram_alias

  /* The stack sits below the exit device page */
  stack_top = 0x801fe000;

  .tohost 0x801ff000 (NOLOAD) : {
    *(.tohost)
  } > ram

  /DISCARD/ : {
    *(.comment .note .note.* .riscv.attributes)
  }
}
