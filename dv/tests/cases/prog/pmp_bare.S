// M, S and U in Bare mode in one page, with PMP guarding two regions from S and U
#include "lth_test.h"

#define GUARD_ONE 0x800
#define GUARD_TWO 0xc00
#define GUARD_SIZE 64

// The page layout below depends on exact offsets
  .option norelax

// Point the handler's resume address at label
.macro resume_at label
  la t0, \label
  sd t0, trap_resume, t1
.endm

  .text
  .balign 4096
pmp_page:
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 0

  // Entries 0 and 1 guard the regions with read only, entry 2 opens the rest
  la t0, pmp_page + GUARD_ONE
  srli t0, t0, 2
  ori t0, t0, GUARD_SIZE / 8 - 1
  csrw pmpaddr0, t0
  la t0, pmp_page + GUARD_TWO
  srli t0, t0, 2
  ori t0, t0, GUARD_SIZE / 8 - 1
  csrw pmpaddr1, t0
  li t0, -1
  csrw pmpaddr2, t0
  li t0, (PMP_NAPOT | PMP_R) | (PMP_NAPOT | PMP_R) << 8 | (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 16
  csrw pmpcfg0, t0

  // M runs inside the first region
  call guarded_one

  sd sp, m_stack_pointer, t0
  la t0, supervisor_main
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  mret

  // S jumps into region one, crosses into it, then falls into region two
supervisor_main:
  c.addi s0, 1
  c.addi s0, 1
  resume_at supervisor_after_jump
  call guarded_one
supervisor_after_jump:
  resume_at supervisor_after_cross
  j cross_into_one
supervisor_after_cross:
  resume_at supervisor_after_fall
  j fall_into_two
supervisor_after_fall:
  li a7, SYS_TO_U
  la a0, user_main
  ecall

back_in_m:
  ld sp, m_stack_pointer
  call guarded_two
  // M 1000 + 2000, S 2 + 3 + 2, U 5
  expect s0, 3012, 0xa1
  la t0, trap_count
  ld t0, 0(t0)
  expect t0, 6, 0xa2
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .skip pmp_page + GUARD_ONE - 8 - .
  // Three compressed instructions, then one that crosses into the region
cross_into_one:
  c.addi s0, 1
  c.addi s0, 1
  c.addi s0, 1
  .option push
  .option norvc
  addi s0, s0, 100
  .option pop

guarded_one:
  .option push
  .option norvc
  addi s0, s0, 1000
  .option pop
  ret
  .skip pmp_page + GUARD_ONE + GUARD_SIZE - .

user_main:
  c.addi s0, 5
  resume_at user_after_jump
  call guarded_two
user_after_jump:
  li a7, SYS_TO_M
  la a0, back_in_m
  ecall

  .skip pmp_page + GUARD_TWO - 4 - .
  // Two compressed instructions, then the fetch runs into the region
fall_into_two:
  c.addi s0, 1
  c.addi s0, 1

guarded_two:
  .option push
  .option norvc
  addi s0, s0, 2000
  .option pop
  ret
  .skip pmp_page + GUARD_TWO + GUARD_SIZE - .
  .balign 4096

  .bss
  .balign 8
m_stack_pointer:
  .skip 8
