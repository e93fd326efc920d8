// A loop streams from the micro-op cache and now and then rewrites one of
// its own instructions, then runs fence.i and goes on with the new code
#include "lth_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li a6, 0
  li a7, 0
  li s1, 96
  li s2, 72
  la s3, patch_slot
  lw s4, addi_a1_template
  j stream_loop

  // Twelve instructions, mixed sizes, one taken branch at the end. The
  // loop starts in the second half of a line and runs into the next one,
  // so the patched instruction comes with the second beat of its fill.
  .balign 64
  .skip 32
stream_loop:
  addi s1, s1, -1
  c.addi a0, 1
  .option push
  .option norvc
patch_slot:
  addi a1, a1, 1
  .option pop
  c.add a2, a1
  xor a3, a2, a0
  c.slli a3, 1
  add a4, a4, a3
  beq s1, s2, patch
patch_return:
  c.mv a5, a4
  or a6, a6, a5
  sub a7, a7, a6
  bnez s1, stream_loop
  j stream_done

  // The new immediate is the iteration count left, and the next patch
  // comes 24 iterations later
patch:
  addi s2, s2, -24
  slli t0, s1, 20
  or t0, t0, s4
  sw t0, 0(s3)
  fence.i
  j patch_return

stream_done:
  // 24 * 1 + 24 * 72 + 24 * 48 + 24 * 24
  expect a1, 3480, 0x91
  expect a0, 96, 0x92
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .section .rodata
  .balign 4
  .option push
  .option norvc
addi_a1_template:
  addi a1, a1, 0
  .option pop
