// Nested and data-dependent loops, calls, returns and tail calls
#include "lth_test.h"

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)

  // Three nested counted loops
  li s0, 0
  li t0, 5
1:
  li t1, 6
2:
  li t2, 7
3:
  addi s0, s0, 1
  addi t2, t2, -1
  bnez t2, 3b
  addi t1, t1, -1
  bnez t1, 2b
  addi t0, t0, -1
  bnez t0, 1b
  expect s0, 210, 0x31

  // Collatz steps from 27
  li t0, 27
  li s0, 0
  li t2, 1
4:
  beq t0, t2, 6f
  andi t1, t0, 1
  beqz t1, 5f
  slli t1, t0, 1
  add t0, t0, t1
  addi t0, t0, 1
  addi s0, s0, 1
  j 4b
5:
  srli t0, t0, 1
  addi s0, s0, 1
  j 4b
6:
  expect s0, 111, 0x32

  // Call chains, each repeated so the return stack sees the same pattern
  li s1, 25
  li s0, 0
7:
  call chain_a
  call leaf_add
  call tail_entry
  addi s1, s1, -1
  bnez s1, 7b
  // chain_a adds 1 + 2 + 3, leaf_add 10, tail_entry 100 + 10
  expect s0, 25 * 126, 0x33

  // Compiled kernels: CRC-32 check value, sort and a matrix product
  la a0, check_string
  li a1, 9
  call crc32_bytes
  // A uint32_t comes back sign-extended
  li t0, 0xcbf43926
  sext.w t0, t0
  bne a0, t0, loops_fail

  la a0, sort_values
  li a1, 24
  call insertion_sort
  la t0, sort_values
  li t1, 23
8:
  lw t2, 0(t0)
  lw t3, 4(t0)
  bgt t2, t3, loops_fail
  addi t0, t0, 4
  addi t1, t1, -1
  bnez t1, 8b

  la a0, matrix_left
  la a1, matrix_right
  li a2, 4
  call matrix_trace_product
  // The right matrix is 3 times the identity, so this is 3 * (1 + 6 + 11 + 16)
  expect a0, 102, 0x34

  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  li a0, 0
  ret

loops_fail:
  li a0, 0x35
  j lth_exit

chain_a:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi s0, s0, 1
  call chain_b
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

chain_b:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi s0, s0, 2
  call chain_c
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

chain_c:
  addi s0, s0, 3
  ret

leaf_add:
  addi s0, s0, 10
  ret

tail_entry:
  addi s0, s0, 100
  tail leaf_add

  .data
check_string:
  .ascii "123456789"
  .balign 4
sort_values:
  .word 17, -4, 99, 0, 23, 23, -100, 5, 64, 12, -7, 31
  .word 8, 1, 77, -2, 45, 3, 19, -55, 60, 2, 11, 6
matrix_left:
  .word 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
matrix_right:
  .word 3, 0, 0, 0, 0, 3, 0, 0, 0, 0, 3, 0, 0, 0, 0, 3
