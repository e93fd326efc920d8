// One loop address run under several fetch contexts: M and S on the same
// Bare page, S denied by PMP on another, and S under two ASIDs whose
// mappings of one virtual page point at different code
#include "lth_test.h"

#define PAGE_SIZE 4096
#define CONTEXT_VA 0x40000000
#define LEVEL_4K 0
#define LEVEL_1G 2

// The page layout below depends on exact offsets
  .option norelax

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

// In S: give up through M unless the register holds the value
.macro check reg, value
  li t6, \value
  beq \reg, t6, 1000f
  li a7, 0x7e
  ecall
1000:
.endm

// Counting loop of twelve instructions, position independent, with the
// step in its first instruction: a0 iterations, result in a1
.macro context_loop step
  li a1, 0
1:
  addi a1, a1, \step
  c.addi a2, 1
  xor a3, a3, a1
  c.slli a3, 1
  add a4, a4, a3
  c.mv a5, a4
  or a6, a6, a5
  c.addi a0, -1
  sub t2, t2, a6
  c.or a5, a3
  xor t3, t3, a5
  bnez a0, 1b
  ret
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd sp, m_stack_pointer, t0

  // Entry 0 makes the guard page read only for S and U, entry 1 opens the rest
  pmp_page_address t0, guard_page
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, (PMP_NAPOT | PMP_R) | (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8
  csrw pmpcfg0, t0

  // M streams both loops
  li a0, 40
  call open_loop
  expect a1, 40, 0xb1
  li a0, 40
  call guard_loop
  expect a1, 80, 0xb2

  // Sv39 tables for S: RAM at its own address, and CONTEXT_VA onto code_a
  li a0, 3
  call pt_init
  li a0, RAM_BASE
  li a1, RAM_BASE
  li a2, LEVEL_1G
  li a3, PTE_R | PTE_W | PTE_X
  call pt_map
  li a0, CONTEXT_VA
  la a1, code_a
  li a2, LEVEL_4K
  li a3, PTE_R | PTE_X
  call pt_map
  sd a0, context_leaf, t0
  ld t1, 0(a0)
  sd t1, leaf_to_a, t0
  la t2, code_b
  la t3, code_a
  sub t2, t2, t3
  srli t2, t2, 2
  add t1, t1, t2
  sd t1, leaf_to_b, t0
  li a0, SATP_SV39
  li a1, 1
  call pt_satp
  sd a0, satp_asid_one, t0
  li a0, SATP_SV39
  li a1, 2
  call pt_satp
  sd a0, satp_asid_two, t0

  // Down to S in Bare mode, in the open page
  li a7, SYS_TO_S
  la a0, supervisor_bare
  ecall

back_in_m:
  ld sp, m_stack_pointer
  csrw satp, zero
  sfence.vma
  ld t0, supervisor_done
  expect t0, 1, 0xb3
  la t0, trap_count
  ld t0, 0(t0)
  // One fetch access fault and two ecalls
  expect t0, 3, 0xb4
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  // Open page: S runs the loop that M built, then is refused the guard page
  .balign PAGE_SIZE, 0
open_page:
supervisor_bare:
  li a0, 40
  call open_loop
  check a1, 40
  resume_at supervisor_after_guard
  li a0, 40
  call guard_loop
supervisor_after_guard:

  // Sv39 with ASID 1: CONTEXT_VA runs code_a
  ld t0, satp_asid_one
  csrw satp, t0
  sfence.vma
  li s4, CONTEXT_VA
  li a0, 30
  jalr s4
  check a1, 30

  // ASID 2 with CONTEXT_VA moved onto code_b, with no SFENCE.VMA
  ld s1, context_leaf
  ld t0, leaf_to_b
  sd t0, 0(s1)
  ld t0, satp_asid_two
  csrw satp, t0
  li a0, 30
  jalr s4
  check a1, 150

  // Back to ASID 1 and code_a, again with no SFENCE.VMA
  ld t0, leaf_to_a
  sd t0, 0(s1)
  ld t0, satp_asid_one
  csrw satp, t0
  li a0, 30
  jalr s4
  check a1, 30

  li t0, 1
  sd t0, supervisor_done, t1
  li a7, SYS_TO_M
  la a0, back_in_m
  ecall

  .balign 64
open_loop:
  context_loop 1
  .balign PAGE_SIZE, 0

  // Guard page, denied to S and U
guard_page:
guard_loop:
  context_loop 2
  .balign PAGE_SIZE, 0

  // The two pages that CONTEXT_VA maps, same layout and other steps
code_a:
  context_loop 1
  .balign PAGE_SIZE, 0
code_b:
  context_loop 5
  .balign PAGE_SIZE, 0

  .data
  .balign 8
context_leaf:
  .dword 0
leaf_to_a:
  .dword 0
leaf_to_b:
  .dword 0
satp_asid_one:
  .dword 0
satp_asid_two:
  .dword 0
supervisor_done:
  .dword 0

  .bss
  .balign 8
m_stack_pointer:
  .skip 8
