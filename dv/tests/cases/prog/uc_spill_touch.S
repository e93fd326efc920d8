// A loop that streams from the micro-op cache while calls refill the I-cache set of its spill line
#include "lth_test.h"

#define PASSES 160
#define CALLEES 6

  .altmacro

// Eight instructions of the loop body, one block that reaches the window end
.macro body index
  add a0, a0, a1
  xori a1, a1, (\index * 37) % 1024
  ld a2, (\index * 8) % 256(s0)
  sub a3, a3, a2
  slli a4, a0, \index % 13
  or a5, a5, a4
  lw a6, (\index * 4) % 256(s0)
  addw a7, a7, a6
.endm

.macro bodies first, last
  body \first
  .if \last - \first
  bodies %(\first + 1), \last
  .endif
.endm

// Each callee sits 64 bytes into its own 16 KiB region, so its line falls
// in the I-cache set of the loop head's second line
.macro callee index
  .balign 16384
  .rept 16
  nop
  .endr
callee_\index:
  addi t3, t3, \index + 1
  xor t4, t4, t3
  ret
.endm

.macro call_site index
  .balign 64
call_\index:
  call callee_\index
  j loop_tail
.endm

  .text
  .globl main
main:
  mv s11, ra
  la s0, loop_data
  li s2, PASSES
  li s3, 0
  li s4, CALLEES
  li a0, 1
  li a1, 7
  j loop_head

  // The head block starts 8 bytes before a line ends and jumps from the
  // next line, in which no other block of the loop starts. Only the
  // micro-op cache's touches keep that line young while the loop streams.
  .balign 16384
  .rept 14
  nop
  .endr
loop_head:
  addi s2, s2, -1
  add a0, a0, a1
  xor a1, a1, a0
  slli a2, a0, 3
  or a3, a3, a2
  j loop_body

  // The body is longer than the FTQ, so prediction cannot reach the next
  // callee before the head is looked up again
  .balign 2048
loop_body:
  bodies 0, 35

  // One callee a pass, in turn, each called from a line of its own so no
  // micro-op cache set holds more than four of the loop's blocks
  addi s3, s3, 1
  bne s3, s4, 1f
  li s3, 0
1:
  beqz s3, call_0
  li t0, 1
  beq s3, t0, call_1
  li t0, 2
  beq s3, t0, call_2
  li t0, 3
  beq s3, t0, call_3
  li t0, 4
  beq s3, t0, call_4
  j call_5
  call_site 0
  call_site 1
  call_site 2
  call_site 3
  call_site 4
  call_site 5

  // The block before the head crosses into the next line as well. With
  // that, the I-cache reads no access of the head's second line while the
  // loop streams, which the testbench counts.
  .balign 64
  .rept 13
  nop
  .endr
loop_tail:
  addi s7, s7, 1
  xor t5, t5, s7
  add t6, t6, t5
  bnez s2, loop_head
  expect s3, PASSES % CALLEES, 0xd1
  mv ra, s11
  li a0, 0
  ret

  callee 0
  callee 1
  callee 2
  callee 3
  callee 4
  callee 5

  .data
  .balign 64
loop_data:
  .set word, 0
  .rept 32
  .dword 0x3c6ef372fe94f82b + word * 0x9e3779b97f4a7c15
  .set word, word + 1
  .endr
