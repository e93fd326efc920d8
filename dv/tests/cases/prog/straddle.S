// 32-bit instructions across 64-byte lines and 4 KiB pages, in M and under Sv39
#include "lth_test.h"

#define PAGE_WINDOW 0x400000
#define SPLIT_VA 0x800000
#define FAULT_STRADDLE_VA 0x803000
#define FAULT_FALL_VA 0x806000

// addi s0, s0, 16, stored as two halfwords where the halves are far apart
#define SPLIT_LOW 0x0413
#define SPLIT_HIGH 0x0104

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  // In M, physical addresses
  li s0, 0
  li s1, 8
1:
  call line_cross
  call line_cross_middle
  addi s1, s1, -1
  bnez s1, 1b
  call page_cross
  expect s0, 8 * (41 + 25) + 6, 0x91

  // Tables: our code and data in the page window
  li a0, 3
  call pt_init
  la a0, straddle_code
  la a1, straddle_code_end
  li a2, PTE_R | PTE_X
  call map_window
  la a0, trap_count
  srli a0, a0, 12
  slli a0, a0, 12
  li a1, 4096
  add a1, a1, a0
  li a2, PTE_R | PTE_W
  call map_window

  // The split pair, in reverse physical order
  li a0, SPLIT_VA
  la a1, split_head_page
  li a2, 0
  li a3, PTE_R | PTE_X
  call pt_map
  li a0, SPLIT_VA + 4096
  la a1, split_tail_page
  li a2, 0
  li a3, PTE_R | PTE_X
  call pt_map

  // Two pages whose next page is left unmapped
  li a0, FAULT_STRADDLE_VA
  la a1, fault_straddle_page
  li a2, 0
  li a3, PTE_R | PTE_X
  call pt_map
  li a0, FAULT_FALL_VA
  la a1, fault_fall_page
  li a2, 0
  li a3, PTE_R | PTE_X
  call pt_map

  li a0, SATP_SV39
  li a1, 1
  call pt_satp
  csrw satp, a0
  sfence.vma

  // Into S, in the page window
  sd sp, m_stack_pointer, t0
  la t0, supervisor_main
  li t1, PAGE_WINDOW - RAM_BASE
  add t0, t0, t1
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  mret

  // The handler returns here with the stack pointer of S
back_in_m:
  ld sp, m_stack_pointer
  csrw satp, zero
  sfence.vma
  la t0, trap_count
  ld t0, 0(t0)
  expect t0, 3, 0x92
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

// Map [a0, a1) into the page window with flags a2
map_window:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s2, 16(sp)
  sd s3, 8(sp)
  sd s4, 0(sp)
  mv s2, a0
  mv s3, a1
  mv s4, a2
1:
  li t0, PAGE_WINDOW - RAM_BASE
  add a0, s2, t0
  mv a1, s2
  li a2, 0
  mv a3, s4
  call pt_map
  li t0, 4096
  add s2, s2, t0
  bltu s2, s3, 1b
  ld s4, 0(sp)
  ld s3, 8(sp)
  ld s2, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

// Code that both M and S run, S through the page window
  .balign 4096
straddle_code:
supervisor_main:
  la sp, supervisor_stack_top
  li s0, 0
  li s1, 4
1:
  call line_cross
  call line_cross_middle
  addi s1, s1, -1
  bnez s1, 1b
  call page_cross

  // Across the split pair, twice
  li s2, SPLIT_VA + 4088
  jalr s2
  jalr s2

  // Fetch page faults, each resumed by the M handler
  la t0, after_straddle_fault
  sd t0, trap_resume, t1
  li s2, FAULT_STRADDLE_VA + 4092
  jalr s2
after_straddle_fault:
  la t0, after_fall_fault
  sd t0, trap_resume, t1
  li s2, FAULT_FALL_VA + 4094
  jalr s2
after_fall_fault:
  // Lines and page 4 * 66 + 6, split pair 2 * 20, fault pages 1 + 1
  li t0, 4 * (41 + 25) + 6 + 2 * 20 + 2
  bne s0, t0, supervisor_fail
  li a7, SYS_TO_M
  la a0, back_in_m
  li t0, RAM_BASE - PAGE_WINDOW
  add a0, a0, t0
  ecall
supervisor_fail:
  li a7, 0x7e
  ecall

  // A compressed instruction first puts the 32-bit ones at 2 mod 4, so
  // every one at offset 62 crosses a line
  .balign 64
line_cross:
  c.addi s0, 1
  .option push
  .option norvc
  .rept 40
  addi s0, s0, 1
  .endr
  .option pop
  ret

  // Entered at an instruction that crosses a line
  .balign 64
  c.nop
  .option push
  .option norvc
  .rept 15
  addi s0, s0, 100
  .endr
line_cross_middle:
  .rept 25
  addi s0, s0, 1
  .endr
  .option pop
  ret

  // A jump across a physically contiguous page boundary
  .balign 4096
  .skip 4096 - 8
page_cross:
  c.addi s0, 1
  c.addi s0, 1
  c.addi s0, 1
  .option push
  .option norvc
  j 1f
  .option pop
  c.ebreak
1:
  c.addi s0, 3
  ret
  .balign 4096
straddle_code_end:

// Second page of the split pair: it holds the upper half of the straddling
// instruction, so it comes first physically
split_tail_page:
  .half SPLIT_HIGH
  c.addi s0, 1
  ret
  .balign 4096

// First page of the split pair
split_head_page:
  .skip 4096 - 8
  c.addi s0, 1
  c.addi s0, 1
  c.addi s0, 1
  .half SPLIT_LOW

// The straddling instruction faults on the unmapped next page
fault_straddle_page:
  .skip 4096 - 4
  c.addi s0, 1
  .half SPLIT_LOW

// A compressed instruction ends the page, then the fetch falls off it
fault_fall_page:
  .skip 4096 - 2
  c.addi s0, 1
  .balign 4096

  .data
  .balign 1024
  .skip 1024
supervisor_stack_top:

  .bss
  .balign 8
m_stack_pointer:
  .skip 8
