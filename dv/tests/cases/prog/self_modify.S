// Stores of new instructions, fence.i, then execution of the new code
#include "lth_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  // Rewrite a 32-bit instruction in the line being executed: addi a1, a1, k
  li a1, 0
  li s1, 16
  la s2, patch_word_slot
  lw s3, addi_a1_template
1:
  slli t0, s1, 20
  or t0, t0, s3
  sw t0, 0(s2)
  fence.i
  .option push
  .option norvc
  .balign 4
patch_word_slot:
  addi a1, a1, 0
  .option pop
  addi s1, s1, -1
  bnez s1, 1b
  expect a1, 136, 0x71

  // Rewrite a compressed instruction: c.li a2, k, with k in bits 6:2
  li s0, 0
  li s1, 20
  la s2, patch_half_slot
  lhu s3, c_li_a2_template
2:
  slli t0, s1, 2
  or t0, t0, s3
  sh t0, 0(s2)
  fence.i
patch_half_slot:
  c.li a2, 0
  add s0, s0, a2
  addi s1, s1, -1
  bnez s1, 2b
  expect s0, 210, 0x72

  // Swap one 32-bit instruction for two compressed ones and back
  li a3, 0
  li s1, 6
  la s2, patch_size_slot
  lw s3, wide_form
  lw s4, narrow_form
3:
  andi t0, s1, 1
  mv t1, s3
  beqz t0, 4f
  mv t1, s4
4:
  sw t1, 0(s2)
  fence.i
  .option push
  .option norvc
  .balign 4
patch_size_slot:
  addi a3, a3, 100
  .option pop
  addi s1, s1, -1
  bnez s1, 3b
  expect a3, 309, 0x73

  // Copy a routine into a buffer that starts inside a line, then patch its count
  la t0, copy_template
  la t1, copy_buffer + 40
  la t2, copy_template_end
5:
  ld t3, 0(t0)
  sd t3, 0(t1)
  addi t0, t0, 8
  addi t1, t1, 8
  bltu t0, t2, 5b
  fence.i
  li a0, 0
  jal ra, copy_buffer + 40
  expect a0, 15, 0x74

  lw t0, copy_count_template
  li t1, 9 << 20
  or t0, t0, t1
  sw t0, copy_buffer + 40, t1
  fence.i
  li a0, 0
  jal ra, copy_buffer + 40
  expect a0, 45, 0x75

  // Rewrite a routine that was run before, in another line
  call patched_leaf
  expect a0, 1, 0x76
  lw t0, leaf_return_two
  sw t0, patched_leaf, t1
  fence.i
  call patched_leaf
  expect a0, 2, 0x77

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 64
patched_leaf:
  .option push
  .option norvc
  li a0, 1
  .option pop
  ret

  .balign 8
copy_template:
  .option push
  .option norvc
  addi t0, zero, 5
  .option pop
1:
  add a0, a0, t0
  addi t0, t0, -1
  bnez t0, 1b
  ret
  .balign 8
copy_template_end:

  .balign 64
copy_buffer:
  .skip 128

// Instruction templates, assembled here and copied into code
  .section .rodata
  .balign 4
  .option push
  .option norvc
addi_a1_template:
  addi a1, a1, 0
copy_count_template:
  addi t0, zero, 0
wide_form:
  addi a3, a3, 100
leaf_return_two:
  li a0, 2
  .option pop
narrow_form:
  c.addi a3, 1
  c.addi a3, 2
c_li_a2_template:
  c.li a2, 0
  .half 0
