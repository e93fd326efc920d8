// 48 groups of four blocks, one of each line end: eight 32-bit instructions
// that reach the window end, eight compressed ones, a taken bnez and a j.
// The 96 taken branches of a pass are more than the micro-BTB holds.
#include "lth_test.h"

#define GROUPS 48
#define PASSES 64

  .altmacro

.macro group index, next
  .balign 128
group_\index:
  // Window end, eighth instruction at offset 28
  .option push
  .option norvc
  addi a0, a0, \index
  xor a1, a1, a0
  add a2, a2, a1
  addi a3, a3, 1
  sub a4, a4, a2
  or a5, a5, a4
  slli a6, a5, 3
  xor a7, a7, a6
  .option pop

  // Eighth compressed instruction ends at offset 48
  .option push
  .option rvc
  c.addi a0, 1
  c.add a1, a0
  c.xor a2, a1
  c.addi a4, -1
  c.and a5, a2
  c.or a4, a3
  c.slli a1, 1
  c.mv a6, a0
  .option pop

  // Taken conditional branch at offset 56
  .option push
  .option norvc
  add t0, t0, a0
  xor t1, t1, t0
  bnez s2, 1f
  addi t2, t2, 1
  .option pop

  // Jump at offset 80
1:
  .option push
  .option norvc
  addi s3, s3, 1
  sub t3, t3, a1
  or t4, t4, t3
  add t5, t5, a2
  .if \next == GROUPS
  j pass_end
  .else
  j group_\next
  .endif
  .option pop
.endm

.macro groups first, last
  group \first, %(\first + 1)
  .if \last - \first
  groups %(\first + 1), \last
  .endif
.endm

  .text
  .globl main
main:
  li s1, PASSES
  li s2, 1
  li s3, 0
  j group_0

  groups 0, 23
  groups 24, 47

pass_end:
  addi s1, s1, -1
  bnez s1, group_0

  expect s3, GROUPS * PASSES, 0xc1
  li a0, 0
  ret
