// M-mode trap handler shared by every program
#include "lth_test.h"

  .section .text.trap, "ax", @progbits
  .balign 64
  .globl trap_entry
trap_entry:
  csrrw sp, mscratch, sp
  sd t0, 0(sp)
  sd t1, 8(sp)
  sd t2, 16(sp)

  // Count every trap
  la t0, trap_count
  ld t1, 0(t0)
  addi t1, t1, 1
  sd t1, 0(t0)

  csrr t0, mcause
  bltz t0, trap_fail
  li t1, CAUSE_ILLEGAL
  beq t0, t1, skip_by_tval
  li t1, CAUSE_BREAKPOINT
  beq t0, t1, skip_by_memory
  li t1, CAUSE_USER_ECALL
  beq t0, t1, ecall_service
  li t1, CAUSE_SUPERVISOR_ECALL
  beq t0, t1, ecall_service
  li t1, CAUSE_MACHINE_ECALL
  beq t0, t1, ecall_service
  li t1, CAUSE_FETCH_ACCESS
  beq t0, t1, resume
  li t1, CAUSE_FETCH_PAGE_FAULT
  beq t0, t1, resume
  j trap_fail

  // The illegal encoding sits in mtval, so its low bits give the size
skip_by_tval:
  csrr t1, mtval
  j skip

  // Breakpoints are only raised in M mode or Bare mode, so mepc is physical
skip_by_memory:
  csrr t1, mepc
  lhu t1, 0(t1)

skip:
  andi t1, t1, 3
  li t2, 3
  csrr t0, mepc
  addi t0, t0, 2
  bne t1, t2, 1f
  addi t0, t0, 2
1:
  csrw mepc, t0
  j trap_return

  // Service in a7, argument in a0
ecall_service:
  li t1, SYS_TO_M
  beq a7, t1, to_m
  li t1, SYS_SKIP
  beq a7, t1, skip_ecall
  li t1, SYS_TO_S
  beq a7, t1, to_s
  li t1, SYS_TO_U
  beq a7, t1, to_u
  li t0, 0x7f
  j fail_code

skip_ecall:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  j trap_return

to_m:
  li t1, MSTATUS_MPP
  csrs mstatus, t1
  csrw mepc, a0
  j trap_return

to_s:
  li t1, MSTATUS_MPP
  csrc mstatus, t1
  li t1, MSTATUS_MPP_S
  csrs mstatus, t1
  csrw mepc, a0
  j trap_return

to_u:
  li t1, MSTATUS_MPP
  csrc mstatus, t1
  csrw mepc, a0
  j trap_return

  // The program sets trap_resume before each fetch fault it provokes
resume:
  la t1, trap_resume
  ld t0, 0(t1)
  beqz t0, trap_fail
  sd zero, 0(t1)
  csrw mepc, t0

trap_return:
  ld t0, 0(sp)
  ld t1, 8(sp)
  ld t2, 16(sp)
  csrrw sp, mscratch, sp
  mret

  // Exit code 0x80 plus the cause, or 0x7f for an unknown service
trap_fail:
  csrr t0, mcause
  andi t0, t0, 0x3f
  ori t0, t0, 0x80
fail_code:
  slli t0, t0, 1
  ori t0, t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b

  .section .data.trap, "aw", @progbits
  .balign 8
  .globl trap_count
trap_count:
  .dword 0
  .globl trap_resume
trap_resume:
  .dword 0

  .section .bss.trap, "aw", @nobits
  .balign 64
  .globl trap_frame
trap_frame:
  .skip 64
