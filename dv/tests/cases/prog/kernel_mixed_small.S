// Delivery kernel, mixed RVC within the micro-BTB's reach: 24 blocks of 12 instructions, 70 passes
#include "lth_test.h"

.set block, 0

// Eight instructions in 22 bytes, so the first block ends after its eighth
// and needs a micro-BTB entry like the second, which ends at a taken branch.
// There are no stores, because the testbench's L2 invalidates every stored
// line and the probes would take I-cache cycles from fetch.
.macro block_mixed_small
  .set block, block + 1
  c.add a0, a1
  addi a1, a1, (block * 43) % 1024
  c.slli a2, 1 + block % 29
  c.sub a3, a2
  ld a6, (block * 8) % 256(s0)
  c.addi a5, 1 + block % 31
  c.or a4, a0
  srli a6, a3, block % 19
  c.and a5, a3
  xor a7, a7, a6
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
  li s10, 71
  .balign 64
kernel_top:
  c.add a0, a1
  addi a1, a1, 0x2b1
  c.slli a2, 5
  c.sub a3, a2
  ld a6, 0(s0)
  c.addi a5, 3
  c.or a4, a0
  srli a6, a3, 7
  c.and a5, a3
  addi s10, s10, -1
  c.lw a4, 8(s0)
  bnez s10, 1f
  j kernel_done
1:
  .rept 22
  block_mixed_small
  .endr
  c.add a0, a1
  addi a1, a1, 0x1d3
  c.slli a2, 11
  c.sub a3, a2
  ld a6, 16(s0)
  c.addi a5, 13
  c.or a4, a0
  srli a6, a3, 3
  c.and a5, a3
  xor a7, a7, a6
  c.lw a4, 20(s0)
  j kernel_top

kernel_done:
  li a0, 0
  ret

  .data
  .balign 64
kernel_data:
  .set word, 0
  .rept 32
  .dword 0x6a09e667f3bcc908 ^ (word * 0x100000001b3)
  .set word, word + 1
  .endr
