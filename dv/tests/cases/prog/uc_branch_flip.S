// A 12-instruction loop whose beq at +8 is taken for the first passes and
// not taken afterwards, so the loop head's line is built to the beq first
// and must be built again to the eighth instruction
#include "lth_test.h"

#define TAKEN_PASSES 40
#define FALL_PASSES 200

  .option norvc

  .text
  .globl main
main:
  li s1, TAKEN_PASSES
  li s3, 0
  li s4, 0
  li t1, 0
  j loop_top

  .balign 64
loop_top:
  addi s3, s3, 1
  xor a1, a1, a0
  beq t1, zero, loop_skip
  add a2, a2, a1
  sub a4, a4, a2
  or a5, a5, a4
  slli a6, a5, 3
  xor a7, a7, a6
  addi a0, a0, 5
loop_skip:
  add t0, t0, a0
  addi s1, s1, -1
  bnez s1, loop_top

  // Second phase runs the same loop with the beq not taken
  bnez s4, done
  li s4, 1
  li t1, 1
  li s1, FALL_PASSES
  j loop_top

done:
  expect s3, TAKEN_PASSES + FALL_PASSES, 0xc1
  li a0, 0
  ret
