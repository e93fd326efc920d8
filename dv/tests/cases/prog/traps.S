// Ecall, ebreak and illegal or reserved encodings, each skipped by the handler
#include "lth_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s1, 3
  li s2, 0

trap_loop:
  // Environment calls
  li a7, SYS_SKIP
  ecall
  addi s2, s2, 1
  la a0, after_jump
  li a7, SYS_TO_M
  ecall
  li a0, 0x41
  j lth_exit
after_jump:

  // Breakpoints, 32-bit and compressed
  ebreak
  addi s2, s2, 1
  c.ebreak
  c.addi s2, 1

  // Reserved compressed encodings
  .option push
  .option norvc
  .half 0x0000 // all zero
  .half 0x0004 // c.addi4spn with a zero immediate
  .half 0x6081 // c.lui with a zero immediate
  .half 0x6101 // c.addi16sp with a zero immediate
  .half 0x4002 // c.lwsp to x0
  .half 0x6002 // c.ldsp to x0
  .half 0x8002 // c.jr through x0
  .half 0x8000 // quadrant 0, funct3 100
  .half 0x9c41 // quadrant 1, funct6 100111 with funct2 10

  // Compressed hints, which are legal
  .half 0x4015 // c.li x0, 5
  .half 0x802a // c.mv x0, a0
  .half 0x902a // c.add x0, a0

  // Illegal and reserved 32-bit encodings
  .word 0x0000006b // reserved major opcode
  .word 0x0000000b // custom-0, not implemented
  .word 0x00007003 // load with funct3 111
  .word 0xfe000033 // OP with funct7 1111111
  .word 0x00000057 // vector opcode without the V extension
  .word 0x00005053 // fadd.s with reserved rounding mode 101
  .word 0xc0001073 // write to the read-only cycle CSR
  .word 0x00000000 // two all-zero halfwords
  .option pop

  addi s2, s2, 1
  addi s1, s1, -1
  bnez s1, trap_loop

  // Every pass takes 22 traps
  la t0, trap_count
  ld t1, 0(t0)
  expect t1, 66, 0x42
  expect s2, 12, 0x43

  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
