// Calls through a function table, a switch jump table and computed jumps
#include "lth_test.h"

// Next 32-bit linear congruential value of reg, using tmp
.macro lcg reg, tmp
  li \tmp, 1103515245
  mul \reg, \reg, \tmp
  li \tmp, 12345
  add \reg, \reg, \tmp
  slli \reg, \reg, 32
  srli \reg, \reg, 32
.endm

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  sd s2, 0(sp)

  // Function table, selected by bits 18:16 of the sequence
  li s0, 0
  li s1, 64
  li s2, 1
  la s3, function_table
1:
  lcg s2, t0
  srli t1, s2, 16
  andi t1, t1, 7
  slli t1, t1, 3
  add t1, t1, s3
  ld t1, 0(t1)
  jalr ra, 0(t1)
  addi s1, s1, -1
  bnez s1, 1b
  // Worked out offline from the same sequence
  expect s0, 870, 0x61

  // Switch on bits 15:12 through a table of offsets, as a compiler lays it out
  li s0, 0
  li s1, 48
  li s2, 7
  la s3, switch_table
switch_loop:
  lcg s2, t0
  srli t1, s2, 12
  andi t1, t1, 15
  slli t1, t1, 2
  add t1, t1, s3
  lw t1, 0(t1)
  add t1, t1, s3
  jr t1
switch_join:
  addi s1, s1, -1
  bnez s1, switch_loop
  expect s0, 3706, 0x62

  // Compressed register jumps and an alternate link register
  li s0, 0
  li s1, 16
2:
  la a0, compressed_callee
  c.jalr a0
  la t1, alternate_callee
  jalr t0, 0(t1)
  addi s1, s1, -1
  bnez s1, 2b
  expect s0, 16 * 9, 0x63

  // A chain of computed jumps, each to a target loaded from a table
  li s0, 0
  li s1, 10
3:
  la s3, chain_table
  ld t1, 0(s3)
  jr t1
chain_done:
  addi s1, s1, -1
  bnez s1, 3b
  expect s0, 10 * 15, 0x64

  // A jalr with an offset skips the first two instructions of the target
  la t1, offset_target
  jalr ra, 8(t1)
  expect s0, 10 * 15 + 1, 0x65

  ld s2, 0(sp)
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  li a0, 0
  ret

// Table functions, each adding its own constant
.irp value, 3, 5, 7, 11, 13, 17, 19, 23
add_\value:
  addi s0, s0, \value
  ret
.endr

// Switch cases 0 to 15, case n adding n * n + 1 and varying in length
.irp number, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
case_\number:
  .rept \number % 3
  nop
  .endr
  li t2, \number * \number + 1
  add s0, s0, t2
  j switch_join
.endr

compressed_callee:
  addi s0, s0, 4
  c.jr ra

alternate_callee:
  addi s0, s0, 5
  jr t0

// Each link adds its number and jumps to the next
.irp number, 1, 2, 3, 4, 5
chain_\number:
  addi s0, s0, \number
  ld t1, 8 * \number(s3)
  jr t1
.endr

offset_target:
  li a0, 0x66
  j lth_exit
  addi s0, s0, 1
  ret

  .section .rodata
  .balign 8
function_table:
  .dword add_3, add_5, add_7, add_11, add_13, add_17, add_19, add_23
chain_table:
  .dword chain_1, chain_2, chain_3, chain_4, chain_5, chain_done
  .balign 4
switch_table:
.irp number, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .word case_\number - switch_table
.endr
