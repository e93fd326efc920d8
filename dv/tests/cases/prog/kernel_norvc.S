// Delivery kernel, 32-bit only: 64 blocks of 12 instructions, 26 passes
#include "lth_test.h"

.set block, 0

// Eleven instructions, a taken branch and a gap of 1 to 3 words
.macro block_norvc
  .set block, block + 1
  add a0, a0, a1
  xori a1, a1, (block * 37) % 1024
  slli a2, a0, block % 13
  sub a3, a3, a2
  lw a4, (block * 8) % 256(s8)
  addi a5, a5, block % 100
  or a6, a6, a4
  srli a7, a3, block % 17
  and t0, a7, a1
  addw t1, t1, a5
  ld t2, (block * 16) % 512(s8)
  .if block % 4 == 0
  j 1f
  .elseif block % 4 == 1
  bnez s11, 1f
  .elseif block % 4 == 2
  blt s9, s11, 1f
  .else
  bgeu s11, s9, 1f
  .endif
  .rept 1 + block % 3
  nop
  .endr
1:
.endm

  .text
  .globl main
main:
  la s8, kernel_data
  li s9, 0
  li s10, 27
  li s11, 1
  .balign 64
kernel_top:
  add a0, a0, a1
  xori a1, a1, 0x155
  slli a2, a0, 3
  sub a3, a3, a2
  lw a4, 0(s8)
  addi a5, a5, 7
  or a6, a6, a4
  srli a7, a3, 5
  and t0, a7, a1
  addi s10, s10, -1
  ld t2, 8(s8)
  bnez s10, 1f
  j kernel_done
1:
  .rept 62
  block_norvc
  .endr
  add a0, a0, a1
  xori a1, a1, 0x2aa
  slli a2, a0, 7
  sub a3, a3, a2
  lw a4, 16(s8)
  addi a5, a5, 9
  or a6, a6, a4
  srli a7, a3, 11
  and t0, a7, a1
  addw t1, t1, a5
  ld t2, 24(s8)
  j kernel_top

kernel_done:
  li a0, 0
  ret

  .data
  .balign 64
kernel_data:
  .set word, 0
  .rept 64
  .dword 0x9e3779b97f4a7c15 * (word + 1)
  .set word, word + 1
  .endr
