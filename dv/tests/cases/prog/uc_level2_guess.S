// Mispredicts into lines whose second instruction is a branch that only the level-2 BTB predicts
#include "lth_test.h"

#define PASSES 100
#define GROUPS 8
#define STEPS 40

  .altmacro

// Seven instructions and a jump over a gap, so every step needs a micro-BTB
// entry. The steps fill the micro-BTB in the first pass, before any head's
// beq is taken, and its resident set then keeps the heads out.
.macro step index
  add a0, a0, a1
  xori a1, a1, (\index * 29) % 1024
  sub a2, a2, a0
  slli a3, a2, \index % 11
  or a4, a4, a3
  and a5, a5, a4
  addw a6, a6, a5
  j 1f
  nop
1:
.endm

.macro steps first, last
  step \first
  .if \last - \first
  steps %(\first + 1), \last
  .endif
.endm

// Group k takes the 16 KiB from 0x80008000 + k * 16 KiB. Its head comes
// first, placed so that all eight heads sit in one level-1 BTB set (bank 0,
// row pc[13:6] ^ pc[21:14] = 0x12), where blocks visited in turn keep
// pushing each other out to level 2. The steps of each group use I-cache
// sets of their own. A random branch either goes straight to the head or
// walks the steps to it, so a mispredict that should have taken it lands
// on the head while the wrong path is still in the steps.
.macro group index, next
  .balign 16384
  .skip 1024 + ((0x12 ^ (\index + 2)) - 0x10) * 64

  // Not taken in the first pass, so the line is built with eight
  // instructions, and taken from then on. The beq is second, because a
  // guess never takes a line with a conditional branch in its first 4 bytes.
head_\index:
  add t2, t2, a0
  beq s5, zero, tail_\index
  xor t3, t3, t2
  addi t4, t4, 1
  sub t5, t5, t3
  or t6, t6, t5
  add a7, a7, t6
  addi s3, s3, 1
tail_\index:
  .if \next == GROUPS
  j pass_end
  .else
  j group_\next
  .endif

  .balign 512
  .skip \index * 0x600
group_\index:
  slli t0, s6, 13
  xor s6, s6, t0
  srli t0, s6, 7
  xor s6, s6, t0
  slli t0, s6, 17
  xor s6, s6, t0
  andi t1, s6, 1
  bnez t1, head_\index
  steps %(\index * STEPS), %(\index * STEPS + STEPS - 1)
  j head_\index
.endm

  .text
  .globl main
main:
  li s2, PASSES
  li s3, 0
  li s5, 1
  li s6, 0x2545f4914f6cdd1d
  j group_0

pass_end:
  li s5, 0
  addi s2, s2, -1
  beqz s2, done
  j group_0
done:
  expect s3, GROUPS, 0xe1
  li a0, 0
  ret

  group 0, 1
  group 1, 2
  group 2, 3
  group 3, 4
  group 4, 5
  group 5, 6
  group 6, 7
  group 7, 8
