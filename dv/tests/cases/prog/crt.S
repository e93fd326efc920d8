// Reset entry, exit device and M-mode stack
#include "lth_test.h"

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  la t0, trap_entry
  csrw mtvec, t0
  la t0, trap_frame
  csrw mscratch, t0

  // Open all memory to S and U
  li t0, -1
  csrw pmpaddr0, t0
  li t0, PMP_NAPOT | PMP_R | PMP_W | PMP_X
  csrw pmpcfg0, t0

  li t0, MSTATUS_FS_INITIAL
  csrs mstatus, t0
  la sp, stack_top
  call main

  // Exit code in a0, zero for a pass
  .globl lth_exit
lth_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  .section .tohost, "aw", @nobits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
