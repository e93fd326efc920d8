// M, S and U in Bare mode, with PMP denying S and U execute in two whole pages that M runs from
#include "lth_test.h"

#define PAGE_SIZE 4096

// The page layout below depends on exact offsets
  .option norelax

// Point the handler's resume address at label
.macro resume_at label
  la t0, \label
  sd t0, trap_resume, t1
.endm

// NAPOT pmpaddr value for the page at address
.macro pmp_page_address reg, address
  la \reg, \address
  srli \reg, \reg, 2
  ori \reg, \reg, PAGE_SIZE / 8 - 1
.endm

  .text
  .balign PAGE_SIZE, 0

  // Supervisor page, allowed. M enters it just before mret, so the first
  // S fetch here follows an M fetch of the same page.
supervisor_page:
enter_supervisor:
  sd sp, m_stack_pointer, t0
  la t0, supervisor_main
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  mret

  // S jumps into guard page one, crosses into it, then falls into guard page two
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

  .skip supervisor_page + PAGE_SIZE - 8 - .
  // Three compressed instructions, then one that crosses into guard page one
cross_into_one:
  c.addi s0, 1
  c.addi s0, 1
  c.addi s0, 1
  .option push
  .option norvc
  addi s0, s0, 100
  .option pop

  // Guard page one, denied to S and U. It starts with the second half of
  // the addi above.
guarded_one:
  .option push
  .option norvc
  addi s0, s0, 1000
  .option pop
  ret

  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 0

  // Entries 0 and 1 make the guard pages read only, entry 2 opens the rest
  pmp_page_address t0, supervisor_page + PAGE_SIZE
  csrw pmpaddr0, t0
  pmp_page_address t0, user_page + PAGE_SIZE
  csrw pmpaddr1, t0
  li t0, -1
  csrw pmpaddr2, t0
  li t0, (PMP_NAPOT | PMP_R) | (PMP_NAPOT | PMP_R) << 8 | (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 16
  csrw pmpcfg0, t0

  // M runs in both guard pages
  call guarded_one
  call guarded_two
  j enter_supervisor
  .balign PAGE_SIZE, 0

  // User page, allowed
user_page:
user_main:
  c.addi s0, 5
  resume_at user_after_jump_two
  call guarded_two
user_after_jump_two:
  resume_at user_after_jump_one
  call guarded_one
user_after_jump_one:
  li a7, SYS_TO_M
  la a0, back_in_m
  ecall

  .skip user_page + PAGE_SIZE - 4 - .
  // Two compressed instructions, then the fetch runs into guard page two
fall_into_two:
  c.addi s0, 1
  c.addi s0, 1

  // Guard page two, denied to S and U
guarded_two:
  .option push
  .option norvc
  addi s0, s0, 2000
  .option pop
  ret

  // M runs in both guard pages again after S and U were denied there
back_in_m:
  ld sp, m_stack_pointer
  call guarded_two
  call guarded_one
  // M 2 * (1000 + 2000), S 2 + 3 + 2, U 5
  expect s0, 6012, 0xa1
  // Five fetch access faults and two ecalls
  la t0, trap_count
  ld t0, 0(t0)
  expect t0, 7, 0xa2
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
  .balign PAGE_SIZE, 0

  .bss
  .balign 8
m_stack_pointer:
  .skip 8
