// 160 blocks of eight 32-bit instructions, each ending in a jump two blocks
// ahead, so the micro-BTB cannot hold them, p0 guesses the next block in
// memory, and p2 overrides that guess on every block
#include "lth_test.h"

#define BLOCKS 160
#define PASSES 40

  .option norvc
  .altmacro

.macro block index, target
block_\index:
  addi a0, a0, \index
  xor a1, a1, a0
  add a2, a2, a1
  addi a3, a3, 1
  sub a4, a4, a2
  or a5, a5, a4
  addi a6, a6, 3
  j block_\target
.endm

// Even blocks first, then the odd ones; the last block closes the pass
.macro blocks first, last
  .if \first == BLOCKS - 2
  block \first, 1
  .elseif \first < BLOCKS - 2
  block \first, %(\first + 2)
  .endif
  .if \last - \first
  blocks %(\first + 1), \last
  .endif
.endm

  .text
  .globl main
main:
  li s1, PASSES
  li a0, 0
  li a3, 0
  j block_0

  .balign 64
  blocks 0, 79
  blocks 80, 158
block_159:
  addi a0, a0, 159
  xor a1, a1, a0
  add a2, a2, a1
  addi a3, a3, 1
  sub a4, a4, a2
  or a5, a5, a4
  addi s1, s1, -1
  bnez s1, block_0

  expect a3, BLOCKS * PASSES, 0xc1
  li a0, 0
  ret
