// Recursion deeper than the return stack, then all the way back
#include "lth_test.h"

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s1, 3

recursion_pass:
  li a0, 48
  call sum_down
  expect a0, 1176, 0x51

  li a0, 64
  call sum_down
  expect a0, 2080, 0x52

  // Mutual recursion 45 deep, and 45 is odd
  li a0, 45
  call is_even
  expect a0, 0, 0x53
  li a0, 45
  call is_odd
  expect a0, 1, 0x54

  // Tree recursion, returns of every depth up to 11
  li a0, 11
  call fib
  expect a0, 89, 0x55

  addi s1, s1, -1
  bnez s1, recursion_pass

  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  li a0, 0
  ret

// n + (n - 1) + ... + 1
sum_down:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  call sum_down
  ld t0, 0(sp)
  add a0, a0, t0
  ld ra, 8(sp)
  addi sp, sp, 16
1:
  ret

is_even:
  bnez a0, 1f
  li a0, 1
  ret
1:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  call is_odd
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

is_odd:
  bnez a0, 1f
  li a0, 0
  ret
1:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  call is_even
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

fib:
  li t0, 2
  blt a0, t0, 1f
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd a0, 8(sp)
  addi a0, a0, -1
  call fib
  mv s0, a0
  ld a0, 8(sp)
  addi a0, a0, -2
  call fib
  add a0, a0, s0
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
1:
  ret
