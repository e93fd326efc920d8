#!/usr/bin/env python3
"""Write one random program as two copies whose blocks alias in the BTB."""

import argparse
import random

SEED = 20261221
ITERATIONS = 40
SEGMENTS = 28
FUNCTIONS = 6
CASES = 4

# Registers that the compressed forms reach (x8 to x15)
WORK = ["a0", "a1", "a2", "a3"]
COMPRESSED_CHANCE = 0.5

# With --dense, copy a reaches its eighth instruction early in the window,
# and copy b's entries for the same starts end later and grow its blocks
DENSE_CHANCES = (0.9, 0.2)

# Branch reach of the compressed forms, with room for padding
C_BRANCH_REACH = 240
C_JUMP_REACH = 2000

TRANSFERS = ("c.beqz", "c.bnez", "c.j", "c.jr", "c.jalr")


class Insn:
    """One instruction with a compressed and a 32-bit spelling (either may be None)."""

    def __init__(self, short, long, label=None, size_long=4):
        self.short = short
        self.long = long
        self.label = label
        self.size_long = size_long
        self.transfer = short is not None and short.split()[0] in TRANSFERS


class Label:
    def __init__(self, name):
        self.name = name


def alu(rng):
    rd = rng.choice(WORK)
    rs = rng.choice([r for r in WORK if r != rd])
    imm = rng.choice([i for i in range(-32, 32) if i != 0])
    shift = rng.randint(1, 31)
    kind = rng.randrange(14)
    if kind == 0:
        return Insn(f"c.addi {rd}, {imm}", f"addi {rd}, {rd}, {imm}")
    if kind == 1:
        return Insn(f"c.li {rd}, {imm}", f"addi {rd}, zero, {imm}")
    if kind == 2:
        return Insn(f"c.mv {rd}, {rs}", f"addi {rd}, {rs}, 0")
    if kind == 3:
        return Insn(f"c.add {rd}, {rs}", f"add {rd}, {rd}, {rs}")
    if kind == 4:
        op = rng.choice(["sub", "xor", "or", "and"])
        return Insn(f"c.{op} {rd}, {rs}", f"{op} {rd}, {rd}, {rs}")
    if kind == 5:
        op = rng.choice(["addw", "subw"])
        return Insn(f"c.{op} {rd}, {rs}", f"{op} {rd}, {rd}, {rs}")
    if kind == 6:
        return Insn(f"c.addiw {rd}, {imm}", f"addiw {rd}, {rd}, {imm}")
    if kind == 7:
        op = rng.choice(["slli", "srli", "srai"])
        return Insn(f"c.{op} {rd}, {shift}", f"{op} {rd}, {rd}, {shift}")
    if kind == 8:
        return Insn(f"c.andi {rd}, {imm}", f"andi {rd}, {rd}, {imm}")
    if kind == 9:
        offset = 8 * rng.randrange(32)
        return Insn(f"c.ld {rd}, {offset}(s1)", f"ld {rd}, {offset}(s1)")
    if kind == 10:
        offset = 8 * rng.randrange(32)
        return Insn(f"c.sd {rs}, {offset}(s1)", f"sd {rs}, {offset}(s1)")
    if kind == 11:
        offset = 4 * rng.randrange(32)
        return Insn(f"c.lw {rd}, {offset}(s1)", f"lw {rd}, {offset}(s1)")
    if kind == 12:
        op = rng.choice(["mul", "sltu", "sll", "xor", "addw"])
        return Insn(None, f"{op} {rd}, {rs}, {rng.choice(WORK)}")
    return Insn(None, f"xori {rd}, {rs}, {rng.randint(-2048, 2047)}")


def alu_run(rng, low, high):
    return [alu(rng) for _ in range(rng.randint(low, high))]


# Next xorshift value of s2, then one bit of it in a5
def random_bit(rng):
    bit = rng.randint(1, 40)
    return [
        Insn(None, "slli t0, s2, 13"),
        Insn(None, "xor s2, s2, t0"),
        Insn(None, "srli t0, s2, 7"),
        Insn(None, "xor s2, s2, t0"),
        Insn(None, "slli t0, s2, 17"),
        Insn(None, "xor s2, s2, t0"),
        Insn(None, f"srli a5, s2, {bit}"),
        Insn("c.andi a5, 1", "andi a5, a5, 1"),
    ]


class Program:
    def __init__(self, rng, same_path):
        self.rng = rng
        self.same_path = same_path
        self.serial = 0
        self.items = []

    def label(self, stem):
        self.serial += 1
        return f"{stem}_{self.serial}"

    def emit(self, *items):
        for item in items:
            if isinstance(item, list):
                self.items.extend(item)
            else:
                self.items.append(item)

    def branch(self, op, reg, target):
        return Insn(f"c.{op} {reg}, %", f"{op} {reg}, %", label=target)

    def jump(self, target):
        return Insn("c.j %", "j %", label=target)

    def segment(self, functions):
        rng = self.rng
        kind = rng.randrange(6)
        if kind == 0:
            self.emit(alu_run(rng, 3, 9))
        elif kind == 1:
            head = self.label("inner")
            self.emit(Insn(f"c.li a4, {rng.randint(2, 6)}", f"addi a4, zero, {rng.randint(2, 6)}"))
            self.emit(Label(head), alu_run(rng, 2, 7))
            self.emit(Insn("c.addi a4, -1", "addi a4, a4, -1"), self.branch("bnez", "a4", head))
        elif kind == 2:
            skip = self.label("skip")
            self.emit(random_bit(rng), self.branch("beqz", "a5", skip), alu_run(rng, 1, 6), Label(skip))
        elif kind == 3:
            self.emit(alu_run(rng, 0, 3), Insn(None, "jal ra, %", label=rng.choice(functions)))
        elif kind == 4:
            self.emit(Insn(None, "lla a5, %", label=rng.choice(functions), size_long=8))
            self.emit(Insn("c.jalr a5", "jalr ra, 0(a5)"))
        else:
            self.switch()

    def switch(self):
        rng = self.rng
        number = len(self.tables)
        offset = 8 * CASES * number
        join = self.label("join")
        cases = [self.label(f"case{number}") for _ in range(CASES)]
        self.tables.append(cases)
        self.emit(random_bit(rng)[:6])
        self.emit(
            Insn(None, f"srli a5, s2, {rng.randint(1, 40)}"),
            Insn("c.andi a5, 3", "andi a5, a5, 3"),
            Insn("c.slli a5, 3", "slli a5, a5, 3"),
            Insn("c.add a5, s3", "add a5, a5, s3"),
            Insn(f"c.ld a5, {offset}(a5)" if offset < 256 else None, f"ld a5, {offset}(a5)"),
            Insn("c.jr a5", "jalr zero, 0(a5)"),
        )
        for case in cases:
            self.emit(Label(case), alu_run(rng, 1, 5), self.jump(join))
        self.emit(Label(join))

    def build(self):
        rng = self.rng
        self.tables = []
        functions = [f"func{index}" for index in range(FUNCTIONS)]
        leaves = functions[FUNCTIONS // 2 :]

        # Main loop; the last step jumps to the other copy's loop head
        self.emit(Label("loop"), Insn(None, "lla s3, %", label="table", size_long=8))
        if self.same_path:
            self.emit(Insn(None, f"addi s2, zero, {rng.randint(1, 2047)}"))
        for _ in range(SEGMENTS):
            self.segment(functions)
        self.emit(Insn("c.addi s0, -1", "addi s0, s0, -1"), self.branch("beqz", "s0", "done"))
        self.emit(Insn(None, "lla a5, %", label="@loop", size_long=8), Insn("c.jr a5", "jalr zero, 0(a5)"))
        self.emit(Label("done"), Insn("c.jr s4", "jalr zero, 0(s4)"))

        # Callers save ra and call a leaf; leaves may branch
        for name in functions:
            self.emit(Label(name))
            if name in leaves:
                self.emit(alu_run(rng, 2, 8))
                if rng.random() < 0.5:
                    skip = self.label("skip")
                    self.emit(random_bit(rng), self.branch("bnez", "a5", skip), alu_run(rng, 1, 4), Label(skip))
            else:
                self.emit(
                    Insn("c.addi16sp sp, -16", "addi sp, sp, -16"),
                    Insn("c.sdsp ra, 8(sp)", "sd ra, 8(sp)"),
                    alu_run(rng, 1, 5),
                    Insn(None, "jal ra, %", label=rng.choice(leaves)),
                    alu_run(rng, 1, 5),
                    Insn("c.ldsp ra, 8(sp)", "ld ra, 8(sp)"),
                    Insn("c.addi16sp sp, 16", "addi sp, sp, 16"),
                )
            self.emit(Insn("c.jr ra", "jalr zero, 0(ra)"))


# Encodings of one copy: each compressible instruction is compressed by chance
def choose(items, rng, chance=COMPRESSED_CHANCE):
    return [item.short is not None and rng.random() < chance for item in items if isinstance(item, Insn)]


# With padded transfers, copy a and copy b share the encodings of all other
# instructions, and copy a compresses every jump and branch and follows it
# with a c.nop where copy b has the 32-bit form. Every end of copy b is then
# a boundary in copy a, and the end after a compressed transfer of copy a
# falls inside the transfer of copy b.
def choose_padded(items, rng):
    shared = choose(items, rng)
    insns = [item for item in items if isinstance(item, Insn)]
    copy_a = [item.transfer or short for (item, short) in zip(insns, shared)]
    copy_b = [short and not item.transfer for (item, short) in zip(insns, shared)]
    return [copy_a, copy_b]


def size(item, short, padded):
    if short:
        return 4 if padded and item.transfer else 2
    return item.size_long


# Both copies place every label at one offset, the shorter padded with nops
def lay_out(items, choices, padded):
    offsets = [{}, {}]
    pads = [{}, {}]
    position = [0, 0]
    counters = [0, 0]
    for (index, item) in enumerate(items):
        if isinstance(item, Label):
            target = max(position)
            for copy in (0, 1):
                pads[copy][index] = target - position[copy]
                offsets[copy][item.name] = target
                position[copy] = target
            continue
        for copy in (0, 1):
            position[copy] += size(item, choices[copy][counters[copy]], padded[copy])
            counters[copy] += 1
    return offsets, pads


def reach_ok(items, choices, offsets, padded):
    """Turn off compressed branches whose target is out of reach; True when none was."""
    fine = True
    for copy in (0, 1):
        position = 0
        counter = 0
        for item in items:
            if isinstance(item, Label):
                position = offsets[copy][item.name]
                continue
            short = choices[copy][counter]
            if short and item.label is not None:
                reach = C_JUMP_REACH if item.short.startswith("c.j ") else C_BRANCH_REACH
                if abs(offsets[copy][item.label] - position) > reach:
                    choices[copy][counter] = False
                    fine = False
            position += size(item, short, padded[copy])
            counter += 1
    return fine


def write(path, items, choices, pads, padded, dense, tables, seed, options):
    suffixes = ("a", "b")
    lines = [
        f"// generated by gen_alias_copies.py {options}; do not edit",
        "// Copy a sits at 0x8001_0000 and copy b at 0xC041_0000, which the BTB hash folds",
        "// together, and every label has one offset in both copies",
    ]
    if padded[0]:
        lines += [
            "// Copy a compresses every jump and branch and pads it with a c.nop, where copy b",
            "// has the 32-bit form, and the loop starts in copy b and takes one path every pass",
        ]
    if dense:
        lines += [
            "// Copy a compresses most compressible instructions and copy b few of them, so",
            "// copy b's entries grow copy a's blocks past their eighth instruction",
        ]
    lines += [
        '#include "lth_test.h"',
        "",
        "  .option norelax",
        "",
        "// 32-bit spelling of a compressible instruction",
        ".macro w insn:vararg",
        "  .option push",
        "  .option norvc",
        "  \\insn",
        "  .option pop",
        ".endm",
        "",
        "  .text",
        "  .globl main",
        "main:",
        "  addi sp, sp, -16",
        "  sd ra, 8(sp)",
        "  lla s1, alias_data",
        f"  li s0, {ITERATIONS}",
        "  li s2, 0x2545f4914f6cdd1d",
        "  lla s4, main_back",
        f"  lla a5, loop_{'b' if padded[0] else 'a'}",
        "  jr a5",
        "main_back:",
        "  li a0, 0",
        "  ld ra, 8(sp)",
        "  addi sp, sp, 16",
        "  ret",
        "",
        "  .data",
        "  .balign 8",
        "alias_data:",
    ]
    data_rng = random.Random(seed + 1)
    for _ in range(32):
        lines.append(f"  .dword {data_rng.getrandbits(64):#018x}")

    for copy in (0, 1):
        suffix = suffixes[copy]
        other = suffixes[1 - copy]
        lines += ["", "  .section .rodata", "  .balign 8", f"table_{suffix}:"]
        for cases in tables:
            for case in cases:
                lines.append(f"  .dword {case}_{suffix}")
        lines += ["", f'  .section .alias_{suffix}, "ax", @progbits']
        counter = 0
        for (index, item) in enumerate(items):
            if isinstance(item, Label):
                pad = pads[copy][index]
                while pad:
                    step = 4 if pad >= 4 and pad != 6 else 2
                    lines.append("  w nop" if step == 4 else "  c.nop")
                    pad -= step
                lines.append(f"{item.name}_{suffix}:")
                continue
            short = choices[copy][counter]
            counter += 1
            text = item.short if short else item.long
            if item.label is not None:
                target = f"{item.label[1:]}_{other}" if item.label.startswith("@") else f"{item.label}_{suffix}"
                text = text.replace("%", target)
            lines.append(f"  {text}" if short else f"  w {text}")
            if short and padded[copy] and item.transfer:
                lines.append("  c.nop")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=SEED)
    layout = parser.add_mutually_exclusive_group()
    layout.add_argument("--padded", action="store_true", help="pad copy a's compressed transfers")
    layout.add_argument("--dense", action="store_true", help="compress most of copy a and little of copy b")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    program = Program(rng, args.padded)
    program.build()
    items = program.items
    if args.padded:
        choices = choose_padded(items, random.Random(args.seed + 10))
    else:
        chances = DENSE_CHANCES if args.dense else (COMPRESSED_CHANCE, COMPRESSED_CHANCE)
        choices = [choose(items, random.Random(args.seed + 10 + copy), chances[copy]) for copy in (0, 1)]
    padded = (args.padded, False)
    while True:
        (offsets, pads) = lay_out(items, choices, padded)
        if reach_ok(items, choices, offsets, padded):
            break
    options = f"--seed {args.seed}" + (" --padded" if args.padded else "") + (" --dense" if args.dense else "")
    write(args.output, items, choices, pads, padded, args.dense, program.tables, args.seed, options)


if __name__ == "__main__":
    main()
