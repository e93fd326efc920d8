// 32-bit encodings only: integer, multiply, atomic and floating-point loops
#include "lth_test.h"

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)

  // Sum of squares 1..100 with a multiply
  li t0, 1
  li t1, 100
  li s0, 0
1:
  mul t2, t0, t0
  add s0, s0, t2
  addi t0, t0, 1
  bge t1, t0, 1b
  expect s0, 338350, 0x21

  // Divide and remainder down to zero
  li t0, 1000000
  li t1, 7
  li s0, 0
2:
  remu t2, t0, t1
  add s0, s0, t2
  divu t0, t0, t1
  bnez t0, 2b
  // 1000000 in base 7 is 11333311, so the digit sum is 16
  expect s0, 16, 0x22

  // Copy words, bytes and halves, then sum them back
  la a0, rv32_source
  la a1, rv32_copy
  li t0, 16
3:
  ld t1, 0(a0)
  sd t1, 0(a1)
  lbu t2, 0(a0)
  sb t2, 128(a1)
  lhu t2, 2(a0)
  sh t2, 130(a1)
  lw t2, 4(a0)
  sw t2, 132(a1)
  addi a0, a0, 8
  addi a1, a1, 8
  addi t0, t0, -1
  bltu zero, t0, 3b

  la a1, rv32_copy
  li t0, 16
  li s0, 0
4:
  ld t1, 0(a1)
  add s0, s0, t1
  addi a1, a1, 8
  addi t0, t0, -1
  bgtz t0, 4b
  // Words are 0x0101010101010101 * (1..16), summed
  li t1, 0x0101010101010101 * 136
  bne s0, t1, rv32_fail

  // Atomic add and a load-reserved loop
  la a0, rv32_counter
  li t0, 10
  li t1, 3
5:
  amoadd.d t2, t1, (a0)
  addi t0, t0, -1
  bne t0, zero, 5b
6:
  lr.d t2, (a0)
  addi t2, t2, 5
  sc.d t3, t2, (a0)
  bnez t3, 6b
  ld s0, 0(a0)
  expect s0, 35, 0x23

  // Double-precision sum 0.5 + 1.5 + ... + 9.5
  fmv.d.x ft0, zero
  li t0, 0
  li t1, 10
  li t2, 2
  fcvt.d.l ft2, t2
7:
  fcvt.d.l ft1, t0
  fadd.d ft0, ft0, ft1
  addi t0, t0, 1
  blt t0, t1, 7b
  fcvt.d.l ft3, t1
  fdiv.d ft3, ft3, ft2
  fadd.d ft0, ft0, ft3
  fcvt.l.d s0, ft0, rtz
  expect s0, 50, 0x24

  // Calls through jal and jalr
  li s0, 0
  li t0, 20
8:
  jal ra, rv32_leaf
  la t1, rv32_leaf
  jalr ra, 0(t1)
  addi t0, t0, -1
  bgeu t0, t1, rv32_fail
  bnez t0, 8b
  expect s0, 40 * 0x123, 0x25

  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  li a0, 0
  ret

rv32_fail:
  li a0, 0x26
  j lth_exit

rv32_leaf:
  lui t3, 0
  addi t3, t3, 0x123
  add s0, s0, t3
  jalr zero, 0(ra)

  .data
  .balign 8
rv32_source:
  .set word, 1
  .rept 16
  .dword 0x0101010101010101 * word
  .set word, word + 1
  .endr
rv32_counter:
  .dword 0

  .bss
  .balign 8
rv32_copy:
  .skip 256
