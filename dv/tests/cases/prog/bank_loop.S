// A 12-instruction loop whose two fetch blocks start in the same predictor
// bank: eight instructions in 24 bytes, then four ending in the loop branch
#include "lth_test.h"

  .text
  .globl main
main:
  li a0, 1
  li a1, 3
  li s10, 400
  .balign 64
loop_top:
  c.add a0, a1
  addi a2, a0, 7
  c.slli a1, 1
  xor a3, a2, a1
  c.mv a4, a3
  sub a5, a4, a0
  c.addi a1, 3
  or a6, a5, a2
  // Second block at loop_top + 24, still below bit 5
  c.add a0, a6
  and a7, a6, a3
  c.addi s10, -1
  bnez s10, loop_top

  li a0, 0
  ret
