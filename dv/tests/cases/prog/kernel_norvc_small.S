// Delivery kernel, 32-bit only, within the micro-BTB's reach: 48 blocks of 12 instructions, 35 passes
#include "lth_test.h"

.set block, 0

// Eleven instructions, a taken branch and a gap of 1 to 3 words. The first
// eight reach the window end, so only the second block needs a micro-BTB
// entry. There are no stores, for the reason given in kernel_mixed_small.S.
.macro block_norvc_small
  .set block, block + 1
  add a0, a0, a1
  xori a1, a1, (block * 53) % 1024
  slli a2, a0, block % 11
  sub a3, a3, a2
  ld a4, (block * 8) % 256(s8)
  addi a5, a5, block % 90
  or a6, a6, a4
  srli a7, a3, block % 23
  and t0, a7, a1
  addw t1, t1, a5
  lw t2, (block * 4) % 256(s8)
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
  li s10, 36
  li s11, 1
  .balign 64
kernel_top:
  add a0, a0, a1
  xori a1, a1, 0x3c5
  slli a2, a0, 5
  sub a3, a3, a2
  ld a4, 0(s8)
  addi a5, a5, 11
  or a6, a6, a4
  srli a7, a3, 9
  and t0, a7, a1
  addi s10, s10, -1
  lw t2, 8(s8)
  bnez s10, 1f
  j kernel_done
1:
  .rept 46
  block_norvc_small
  .endr
  add a0, a0, a1
  xori a1, a1, 0x0f3
  slli a2, a0, 13
  sub a3, a3, a2
  ld a4, 16(s8)
  addi a5, a5, 17
  or a6, a6, a4
  srli a7, a3, 15
  and t0, a7, a1
  addw t1, t1, a5
  lw t2, 24(s8)
  j kernel_top

kernel_done:
  li a0, 0
  ret

  .data
  .balign 64
kernel_data:
  .set word, 0
  .rept 32
  .dword 0xbb67ae8584caa73b * (word + 3)
  .set word, word + 1
  .endr
