// Delivery kernel, straight arithmetic: 160 blocks of 12 instructions, 11 passes
#include "lth_test.h"

.set block, 0

// Eleven dependent register operations, a jump and a gap of 2 or 4 bytes
.macro block_alu
  .set block, block + 1
  add a0, a0, a1
  sub a1, a1, a2
  xor a2, a2, a3
  addi a3, a3, (block * 13) % 512
  slli a4, a0, block % 29
  srai a5, a1, block % 31
  or a6, a4, a5
  and a7, a6, a2
  addw t0, t0, a7
  sltu t1, a0, a3
  add t2, t2, t1
  j 1f
  .if block % 2
  c.nop
  .else
  nop
  .endif
1:
.endm

  .text
  .globl main
main:
  li a0, 1
  li a1, 3
  li s10, 12
  .balign 64
kernel_top:
  add a0, a0, a1
  sub a1, a1, a2
  xor a2, a2, a3
  addi a3, a3, 17
  slli a4, a0, 3
  srai a5, a1, 2
  or a6, a4, a5
  and a7, a6, a2
  addw t0, t0, a7
  sltu t1, a0, a3
  addi s10, s10, -1
  bnez s10, 1f
  j kernel_done
1:
  .rept 158
  block_alu
  .endr
  add a0, a0, a1
  sub a1, a1, a2
  xor a2, a2, a3
  addi a3, a3, 5
  slli a4, a0, 1
  srai a5, a1, 7
  or a6, a4, a5
  and a7, a6, a2
  addw t0, t0, a7
  sltu t1, a0, a3
  add t2, t2, t1
  j kernel_top

kernel_done:
  li a0, 0
  ret
