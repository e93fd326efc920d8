// Compressed code in every RVC format, checked against a known sum
#include "lth_test.h"

  .text
  .globl main
main:
  c.addi16sp sp, -64
  c.sdsp ra, 56(sp)
  li s0, 0            // running sum
  li s1, 40           // pass count
  la a5, rvc_buffer

rvc_pass:
  // CI: immediates and shifts
  c.li a0, 7
  c.lui a1, 0x3
  c.addi a0, -3
  c.addiw a1, 5
  c.slli a0, 2
  c.nop

  // CA: register arithmetic on the x8-x15 set
  c.mv a2, a0
  c.mv a3, a1
  c.sub a3, a2
  c.xor a2, a3
  c.or a2, a0
  c.and a3, a1
  c.subw a3, a0
  c.addw a2, a3

  // CB: shifts, mask and branches
  c.srli a3, 3
  c.srai a2, 1
  c.andi a2, 0x1f
  c.beqz a2, 1f
  c.addi a2, 1
1:
  c.bnez a3, 2f
  c.li a3, 1
2:

  // CIW and CSS: frame address and stack stores
  c.addi4spn a4, sp, 16
  c.swsp a2, 0(sp)
  c.sdsp a3, 8(sp)
  fcvt.d.l fa0, a2
  c.fsdsp fa0, 24(sp)

  // CI loads from the stack
  c.lwsp s2, 0(sp)
  c.ldsp s3, 8(sp)
  c.fldsp fa1, 24(sp)

  // CS and CL: stores and loads through a register
  c.sw a2, 0(a5)
  c.sd a3, 8(a5)
  c.fsd fa1, 16(a5)
  c.lw a0, 0(a5)
  c.ld a1, 8(a5)
  c.fld fa2, 16(a5)
  c.sw a2, 0(a4)
  c.lw a3, 0(a4)

  // CR: adds, moves and register jumps
  c.add s0, a0
  c.add s0, a1
  c.add s0, s2
  c.add s0, s3
  c.add s0, a3
  la a0, rvc_leaf
  c.jalr a0
  c.add s0, a0
  c.mv t0, a0
  la a1, 3f
  c.jr a1
  c.li t0, 0
3:
  c.add s0, t0

  // CJ: forward jump over a dead halfword
  c.j 4f
  c.ebreak
4:
  c.addi s1, -1
  c.bnez s1, rvc_pass

  // Each pass adds 0x872, worked out by hand
  expect s0, 40 * 0x872, 0x11

  c.ldsp ra, 56(sp)
  c.addi16sp sp, 64
  c.li a0, 0
  c.jr ra

rvc_leaf:
  c.li a0, 13
  c.slli a0, 1
  c.jr ra

  .data
  .balign 8
rvc_buffer:
  .skip 32
