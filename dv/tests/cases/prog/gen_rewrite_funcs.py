#!/usr/bin/env python3
"""Write the test programs whose functions another agent rewrites."""

import argparse
import random

# Temporaries only: the loops keep their state in s registers and ra
SCRATCH = ["t0", "t1", "t2", "t3", "t4", "t5", "t6"]
SOURCES = ["zero", "ra", "sp", "gp", "tp", "s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5"] + SCRATCH


def compressed(rng):
    rd = rng.choice(SCRATCH)
    imm = rng.choice([i for i in range(-32, 32) if i != 0])
    kind = rng.randrange(6)
    if kind == 0:
        return f"c.addi {rd}, {imm}"
    if kind == 1:
        return f"c.li {rd}, {imm}"
    if kind == 2:
        return f"c.mv {rd}, {rng.choice(SOURCES[1:])}"
    if kind == 3:
        return f"c.add {rd}, {rng.choice(SOURCES[1:])}"
    if kind == 4:
        return f"c.slli {rd}, {rng.randrange(1, 64)}"
    return f"c.addiw {rd}, {imm}"


def full(rng):
    rd = rng.choice(SCRATCH)
    rs1 = rng.choice(SOURCES)
    rs2 = rng.choice(SOURCES)
    kind = rng.randrange(4)
    if kind == 0:
        op = rng.choice(["addi", "slti", "sltiu", "xori", "ori", "andi"])
        return f"{op} {rd}, {rs1}, {rng.randrange(-2048, 2048)}"
    if kind == 1:
        op = rng.choice(["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"])
        return f"{op} {rd}, {rs1}, {rs2}"
    if kind == 2:
        return f"lui {rd}, {rng.randrange(0, 1 << 20):#x}"
    return f"{rng.choice(['addw', 'subw'])} {rd}, {rs1}, {rs2}"


def body(rng, count):
    lines = []
    for _ in range(count):
        if rng.random() < 0.5:
            lines.append(f"  {compressed(rng)}")
        else:
            lines += ["  .option push", "  .option norvc", f"  {full(rng)}", "  .option pop"]
    return lines


# Offsets of the functions in their page: neither starts on a line, and each
# runs into the next line
FUNCTIONS = [("func_a", 0x0C8, 22), ("func_b", 0x1A6, 26)]

# Pages 16 KiB apart share I-cache sets, so a stub at a function's offset in
# each of them competes with the function for the four ways of its sets
EVICT_PAGES = 8
EVICT_STRIDE = 0x4000


def function_page(rng):
    lines = [
        '  .section .text.rewrite, "ax", @progbits',
        "  .option push",
        "  .option norelax",
        "  .balign 4096",
        "  .globl rewrite_page",
        "rewrite_page:",
    ]
    for (name, offset, count) in FUNCTIONS:
        lines += [f"  .org {offset:#x}", f"  .globl {name}", f"{name}:"] + body(rng, count) + ["  ret"]
    for page in range(1, EVICT_PAGES + 1):
        for (name, offset, count) in FUNCTIONS:
            lines += [f"  .org {page * EVICT_STRIDE + offset:#x}"] + body(rng, count // 2) + ["  ret"]
    lines += [f"  .org {EVICT_PAGES * EVICT_STRIDE + 0x1000:#x}", "  .option pop"]
    return lines


# One stub a pass for each function, the pass count picking its page
CALL_STUB = """\
  andi s2, s1, {mask}
  addi s2, s2, 1
  slli s2, s2, 14
  add t0, s3, s2
  addi t0, t0, {offset:#x}
  jalr t0"""

BARE_MAIN = """\
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, {iterations}
  la s3, rewrite_page

  // Loop head; func_b on every other pass
  .balign 64
  .globl loop_head
loop_head:
{filler_one}
  call func_a
{stub_a}
  andi s2, s1, 1
  beqz s2, 1f
{filler_two}
  call func_b
{stub_b}
1:
  addi s1, s1, -1
  bnez s1, loop_head

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
"""

# S runs from RAM mapped at its own address by a 1 GiB page, and calls the
# function page through two windows whose bits 13:12 differ, so one physical
# line sits in two I-cache sets
ALIAS_MAIN = """\
#define WINDOW_ONE 0x40001000
#define WINDOW_TWO 0x40002000
#define LEVEL_4K 0
#define LEVEL_1G 2

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  li a0, 3
  call pt_init
  li a0, RAM_BASE
  li a1, RAM_BASE
  li a2, LEVEL_1G
  li a3, PTE_R | PTE_W | PTE_X
  call pt_map
  li a0, WINDOW_ONE
  la a1, rewrite_page
  li a2, LEVEL_4K
  li a3, PTE_R | PTE_X
  call pt_map
  li a0, WINDOW_TWO
  la a1, rewrite_page
  li a2, LEVEL_4K
  li a3, PTE_R | PTE_X
  call pt_map
  li a0, SATP_SV39
  li a1, 1
  call pt_satp
  csrw satp, a0
  sfence.vma

  la t0, supervisor_loop
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  sd sp, m_stack_pointer, t0
  mret

  // The service call returns here in M
back_in_m:
  ld sp, m_stack_pointer
  csrw satp, zero
  sfence.vma
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  // Loop head; the function page through the first window, and on every
  // other pass through the second
  .balign 64
supervisor_loop:
  li s1, {iterations}
  la s3, rewrite_page
  li s4, WINDOW_ONE
  li s5, WINDOW_TWO
  .globl loop_head
loop_head:
{filler_one}
  addi t0, s4, {func_a:#x}
  jalr t0
{stub_a}
  andi s2, s1, 1
  beqz s2, 1f
{filler_two}
  addi t0, s5, {func_a:#x}
  jalr t0
  addi t0, s5, {func_b:#x}
  jalr t0
  j 2f
1:
  addi t0, s4, {func_b:#x}
  jalr t0
{stub_b}
2:
  addi s1, s1, -1
  bnez s1, loop_head
  la a0, back_in_m
  li a7, SYS_TO_M
  ecall

  .data
  .balign 8
m_stack_pointer:
  .dword 0
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--variant", choices=["bare", "alias"], required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=28)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    template = BARE_MAIN if args.variant == "bare" else ALIAS_MAIN
    # The loop's own straight code
    filler_one = "\n".join(body(rng, 8))
    filler_two = "\n".join(body(rng, 4))
    lines = [
        f"// Generated by gen_rewrite_funcs.py --variant {args.variant} --seed {args.seed}; do not edit",
        '#include "lth_test.h"',
        "",
        template.format(
            iterations=2000,
            func_a=FUNCTIONS[0][1],
            func_b=FUNCTIONS[1][1],
            filler_one=filler_one,
            filler_two=filler_two,
            stub_a=CALL_STUB.format(mask=EVICT_PAGES - 1, offset=FUNCTIONS[0][1]),
            stub_b=CALL_STUB.format(mask=EVICT_PAGES - 1, offset=FUNCTIONS[1][1]),
        ),
    ]
    lines += function_page(rng)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
