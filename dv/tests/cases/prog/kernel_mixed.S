// Delivery kernel, mixed RVC: 128 blocks of 12 instructions, 13 passes
#include "lth_test.h"

.set block, 0

// About half compressed, then a taken branch and a gap of 2 to 6 bytes
.macro block_mixed
  .set block, block + 1
  c.add a0, a1
  addi a1, a1, (block * 29) % 1024
  c.slli a2, 1 + block % 31
  c.sub a3, a2
  lw a6, (block * 4) % 128(s0)
  c.addi a5, 1 + block % 31
  c.or a4, a0
  srli a6, a3, block % 23
  c.and a5, a3
  xor a7, a7, a4
  c.lw a4, (block * 4) % 64(s0)
  .if block % 3 == 0
  c.j 1f
  .elseif block % 3 == 1
  c.bnez s1, 1f
  .else
  bne s1, zero, 1f
  .endif
  .rept 1 + block % 3
  c.nop
  .endr
1:
.endm

  .text
  .globl main
main:
  la s0, kernel_data
  li s1, 1
  li s10, 14
  .balign 64
kernel_top:
  c.add a0, a1
  addi a1, a1, 0x123
  c.slli a2, 3
  c.sub a3, a2
  lw a6, 0(s0)
  c.addi a5, 7
  c.or a4, a0
  srli a6, a3, 5
  c.and a5, a3
  addi s10, s10, -1
  c.lw a4, 4(s0)
  bnez s10, 1f
  j kernel_done
1:
  .rept 126
  block_mixed
  .endr
  c.add a0, a1
  addi a1, a1, 0x321
  c.slli a2, 9
  c.sub a3, a2
  lw a6, 8(s0)
  c.addi a5, 9
  c.or a4, a0
  srli a6, a3, 11
  c.and a5, a3
  xor a7, a7, a4
  c.lw a4, 12(s0)
  j kernel_top

kernel_done:
  li a0, 0
  ret

  .data
  .balign 64
kernel_data:
  .set word, 0
  .rept 32
  .word 0x7f4a7c15 ^ (word * 0x01000193)
  .set word, word + 1
  .endr
