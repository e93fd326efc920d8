#!/usr/bin/env python3
"""Check a commit trace against its memory image, and count what it holds."""

import argparse
import sys

RAM_BASE = 0x8000_0000
RAM_SIZE = 0x20_0000
RESET_PC = RAM_BASE
RAM_DEFAULT = f"{RAM_BASE:#x}:{RAM_SIZE:#x}"

OPCODE_STORE = 0x23
OPCODE_STORE_FP = 0x27
OPCODE_AMO = 0x2F
OPCODE_BRANCH = 0x63
OPCODE_JALR = 0x67
OPCODE_JAL = 0x6F
OPCODE_SYSTEM = 0x73


class CheckError(Exception):
    pass


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def sign_extend(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def successors(pc, bits, size):
    """Return the allowed next pcs, or None where any pc may follow."""
    fall = (pc + size) & (2**64 - 1)
    if size == 2:
        quadrant = bits & 3
        funct3 = field(bits, 15, 13)
        if quadrant == 1 and funct3 == 5:
            offset = (
                (field(bits, 12, 12) << 11)
                | (field(bits, 11, 11) << 4)
                | (field(bits, 10, 9) << 8)
                | (field(bits, 8, 8) << 10)
                | (field(bits, 7, 7) << 6)
                | (field(bits, 6, 6) << 7)
                | (field(bits, 5, 3) << 1)
                | (field(bits, 2, 2) << 5)
            )
            return {(pc + sign_extend(offset, 12)) & (2**64 - 1)}
        if quadrant == 1 and funct3 in (6, 7):
            offset = (
                (field(bits, 12, 12) << 8)
                | (field(bits, 11, 10) << 3)
                | (field(bits, 6, 5) << 6)
                | (field(bits, 4, 3) << 1)
                | (field(bits, 2, 2) << 5)
            )
            return {fall, (pc + sign_extend(offset, 9)) & (2**64 - 1)}
        if quadrant == 2 and funct3 == 4 and field(bits, 11, 7) != 0 and field(bits, 6, 2) == 0:
            return None
        return {fall}
    opcode = bits & 0x7F
    if opcode == OPCODE_JAL:
        offset = (
            (field(bits, 31, 31) << 20)
            | (field(bits, 19, 12) << 12)
            | (field(bits, 20, 20) << 11)
            | (field(bits, 30, 21) << 1)
        )
        return {(pc + sign_extend(offset, 21)) & (2**64 - 1)}
    if opcode == OPCODE_BRANCH:
        offset = (
            (field(bits, 31, 31) << 12)
            | (field(bits, 7, 7) << 11)
            | (field(bits, 30, 25) << 5)
            | (field(bits, 11, 8) << 1)
        )
        return {fall, (pc + sign_extend(offset, 13)) & (2**64 - 1)}
    if opcode == OPCODE_JALR or bits in (0x30200073, 0x10200073):
        return None
    return {fall}


def is_store(bits, size):
    if size == 2:
        quadrant = bits & 3
        funct3 = field(bits, 15, 13)
        return quadrant in (0, 2) and funct3 in (5, 6, 7)
    return (bits & 0x7F) in (OPCODE_STORE, OPCODE_STORE_FP, OPCODE_AMO)


class Memory:
    def __init__(self, ranges):
        self.ranges = [(base, bytearray(size)) for (base, size) in ranges]

    def locate(self, paddr, size):
        for (base, data) in self.ranges:
            if base <= paddr and paddr + size <= base + len(data):
                return data, paddr - base
        raise CheckError(f"physical address {paddr:#x} is outside RAM")

    def read(self, paddr, size):
        (data, start) = self.locate(paddr, size)
        return int.from_bytes(data[start : start + size], "little")

    def write(self, paddr, size, value):
        (data, start) = self.locate(paddr, size)
        data[start : start + size] = value.to_bytes(size, "little")


def parse_ranges(text):
    """Memory ranges in Spike's -m form, base:size[,base:size]."""
    ranges = []
    for part in text.split(","):
        (base, size) = (int(value, 0) for value in part.split(":"))
        ranges.append((base, size))
    return ranges


def fetch_address(memory, satp, priv, vaddr):
    """Physical address of an instruction halfword."""
    mode = satp >> 60
    if priv == 3 or mode == 0:
        return vaddr
    if mode not in (8, 9):
        raise CheckError(f"satp mode {mode} is not handled")
    levels = mode - 5
    va_bits = 12 + 9 * levels
    if sign_extend(vaddr, 64) != sign_extend(vaddr & ((1 << va_bits) - 1), va_bits):
        raise CheckError(f"pc {vaddr:#x} is not canonical for {va_bits}-bit addresses")
    node = field(satp, 43, 0) << 12
    for level in reversed(range(levels)):
        pte = memory.read(node + 8 * field(vaddr, 20 + 9 * level, 12 + 9 * level), 8)
        if not pte & 1:
            raise CheckError(f"pc {vaddr:#x} is not mapped")
        if pte & 0x8:
            if priv == 0 and not pte & 0x10:
                raise CheckError(f"U runs at {vaddr:#x} in a supervisor page")
            if priv == 1 and pte & 0x10:
                raise CheckError(f"S runs at {vaddr:#x} in a user page")
            page_bits = 12 + 9 * level
            return ((field(pte, 53, 10) << 12) >> page_bits << page_bits) | (vaddr & ((1 << page_bits) - 1))
        if pte & 0x2:
            raise CheckError(f"pc {vaddr:#x} is in a page without execute")
        node = field(pte, 53, 10) << 12
    raise CheckError(f"pc {vaddr:#x} has no leaf entry")


def hex_field(text, digits, name):
    if digits is not None and len(text) != digits:
        raise CheckError(f"{name} {text} is not {digits} hex digits")
    if text != text.lower():
        raise CheckError(f"{name} {text} is not lower case")
    try:
        return int(text, 16)
    except ValueError:
        raise CheckError(f"{name} {text} is not hex") from None


def load_memory(path, ranges):
    memory = Memory(ranges)
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# generated by"):
        raise CheckError(f"{path}: no generated-file header")
    for (number, line) in enumerate(lines, 1):
        if line.startswith("#"):
            continue
        parts = line.split(" ")
        if len(parts) != 2:
            raise CheckError(f"{path}:{number}: expected two fields")
        paddr = hex_field(parts[0], 16, "address")
        word = hex_field(parts[1], 16, "word")
        if paddr & 7 or word == 0:
            raise CheckError(f"{path}:{number}: misaligned or zero word")
        memory.write(paddr, 8, word)
    return memory


# Each I record must follow from the one before and match memory at its pc,
# read through the page tables with every earlier store applied
def check_trace(path, memory):
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# generated by"):
        raise CheckError(f"{path}: no generated-file header")

    stats = {"lines": 0, "I": 0, "rvc": 0, "S": 0, "T": 0, "X": 0, "P": 0, "V": 0, "priv": [0, 0, 0, 0]}
    priv = 3
    satp = 0
    allowed = {RESET_PC}
    last = None
    last_bits = None
    last_size = None

    for (number, line) in enumerate(lines, 1):
        if line.startswith("#"):
            continue
        stats["lines"] += 1
        parts = line.split(" ")
        kind = parts[0]
        try:
            if kind == "I":
                if len(parts) != 4:
                    raise CheckError("I needs three fields")
                pc = hex_field(parts[1], 16, "pc")
                size = len(parts[2]) // 2
                bits = hex_field(parts[2], None, "instruction")
                record_priv = hex_field(parts[3], 1, "privilege")
                if len(parts[2]) not in (4, 8) or (bits & 3 == 3) != (size == 4):
                    raise CheckError(f"instruction {parts[2]} has the wrong width")
                if record_priv != priv:
                    raise CheckError(f"privilege {record_priv}, expected {priv}")
                if allowed is not None and pc not in allowed:
                    raise CheckError(f"pc {pc:x} does not follow the previous record")
                fetched = 0
                for half in range(size // 2):
                    paddr = fetch_address(memory, satp, priv, pc + 2 * half)
                    fetched |= memory.read(paddr, 2) << (16 * half)
                if fetched != bits:
                    raise CheckError(f"memory holds {fetched:x} at pc {pc:x}")
                allowed = successors(pc, bits, size)
                (last_bits, last_size) = (bits, size)
                stats["I"] += 1
                stats["rvc"] += size == 2
                stats["priv"][priv] += 1
            elif kind == "S":
                if len(parts) != 4 or last != "I" and last != "S":
                    raise CheckError("S must follow an I or S record")
                paddr = hex_field(parts[1], 16, "address")
                size = hex_field(parts[2], 1, "size")
                if size not in (1, 2, 4, 8):
                    raise CheckError(f"store size {size}")
                data = hex_field(parts[3], 2 * size, "data")
                if not is_store(last_bits, last_size):
                    raise CheckError(f"S follows {last_bits:x}, which does not store")
                memory.write(paddr, size, data)
                stats["S"] += 1
            elif kind == "T":
                if len(parts) != 5:
                    raise CheckError("T needs four fields")
                hex_field(parts[1], None, "cause")
                epc = hex_field(parts[2], 16, "epc")
                hex_field(parts[3], 16, "tval")
                target = hex_field(parts[4], 1, "privilege")
                if target not in (1, 3) or target < priv:
                    raise CheckError(f"trap from {priv} into {target}")
                if allowed is not None and epc not in allowed:
                    raise CheckError(f"epc {epc:x} does not follow the previous record")
                priv = target
                allowed = None
                stats["T"] += 1
            elif kind == "X":
                if len(parts) != 2 or last_bits not in (0x30200073, 0x10200073) or last not in ("I", "S"):
                    raise CheckError("X must follow the I record of an mret or sret")
                priv = hex_field(parts[1], 1, "privilege")
                if priv not in (0, 1, 3) or (last_bits == 0x10200073 and priv == 3):
                    raise CheckError(f"xRET to privilege {priv}")
                stats["X"] += 1
            elif kind == "P":
                if len(parts) != 2 or last_size != 4 or last_bits & 0x7F != OPCODE_SYSTEM or last_bits >> 20 != 0x180:
                    raise CheckError("P must follow the I record of a satp write")
                satp = hex_field(parts[1], 16, "satp")
                stats["P"] += 1
            elif kind == "V":
                if len(parts) != 3 or last_size != 4 or last_bits & 0xFE007FFF != 0x12000073:
                    raise CheckError("V must follow the I record of an sfence.vma")
                hex_field(parts[1], 16, "rs1")
                hex_field(parts[2], 16, "rs2")
                stats["V"] += 1
            else:
                raise CheckError(f"unknown record {kind}")
        except CheckError as error:
            raise CheckError(f"{path}:{number}: {error}") from None
        last = kind

    if last != "I" or not is_store(last_bits, last_size):
        raise CheckError(f"{path}: the last record is not the I record of a store")
    return stats


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("mem")
    parser.add_argument("trace")
    parser.add_argument("--ram", default=RAM_DEFAULT, help="memory ranges as given to spike -m")
    args = parser.parse_args()
    try:
        memory = load_memory(args.mem, parse_ranges(args.ram))
        stats = check_trace(args.trace, memory)
    except (CheckError, OSError) as error:
        sys.exit(f"trace_check: FAIL {error}")
    counted = sum(stats[kind] for kind in ("I", "S", "T", "X", "P", "V"))
    if counted != stats["lines"]:
        sys.exit(f"trace_check: FAIL {args.trace}: {stats['lines']} records, {counted} decoded")
    (user, supervisor, _, machine) = stats["priv"]
    print(
        f"trace_check: PASS {args.trace}: records={stats['lines']} I={stats['I']} rvc={stats['rvc']}"
        f" M={machine} S={supervisor} U={user} S_rec={stats['S']} T={stats['T']} X={stats['X']}"
        f" P={stats['P']} V={stats['V']}"
    )


if __name__ == "__main__":
    main()
