#!/usr/bin/env python3
"""Turn a `spike -l --log-commits` log into a memory image and commit trace."""

import argparse
import re
import subprocess
import sys
import tempfile

RAM_BASE = 0x8000_0000
RAM_SIZE = 0x20_0000
RESET_PC = RAM_BASE
RAM_DEFAULT = f"{RAM_BASE:#x}:{RAM_SIZE:#x}"

CAUSES = {
    "trap_instruction_address_misaligned": 0x0,
    "trap_instruction_access_fault": 0x1,
    "trap_illegal_instruction": 0x2,
    "trap_breakpoint": 0x3,
    "trap_load_address_misaligned": 0x4,
    "trap_load_access_fault": 0x5,
    "trap_store_address_misaligned": 0x6,
    "trap_store_access_fault": 0x7,
    "trap_user_ecall": 0x8,
    "trap_supervisor_ecall": 0x9,
    "trap_machine_ecall": 0xB,
    "trap_instruction_page_fault": 0xC,
    "trap_load_page_fault": 0xD,
    "trap_store_page_fault": 0xF,
}

CSR_MSTATUS = 0x300
CSR_MEDELEG = 0x302
CSR_SATP = 0x180

MSTATUS_SPP = 1 << 8
MSTATUS_MPP_SHIFT = 11
MSTATUS_MPRV = 1 << 17

INSN_MRET = 0x30200073
INSN_SRET = 0x10200073

COMMIT_RE = re.compile(r"^core\s+\d+: ([0-3]) 0x([0-9a-f]{16}) \(0x([0-9a-f]+)\)(.*)$")
DISASM_RE = re.compile(r"^core\s+\d+: 0x[0-9a-f]{16} \(0x[0-9a-f]+\) .*$")
SYMBOL_RE = re.compile(r"^core\s+\d+: >>>>  .*$")
EXCEPTION_RE = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]{16})$")
TVAL_RE = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]{16})$")
REG_RE = re.compile(r"^(x|f)(\d+)$")
CSR_RE = re.compile(r"^c(\d+)_\w+$")


class ConvertError(Exception):
    pass


def parse_ranges(text):
    """Memory ranges in Spike's -m form, base:size[,base:size]."""
    ranges = []
    for part in text.split(","):
        (base, size) = (int(value, 0) for value in part.split(":"))
        ranges.append((base, size))
    return ranges


def load_elf(path, cross, ranges):
    """Load the ELF's bytes through objcopy and find tohost through nm."""
    memory = Memory(ranges)
    with tempfile.NamedTemporaryFile(mode="r", suffix=".hex") as image:
        subprocess.run([cross + "objcopy", "-O", "verilog", path, image.name], check=True)
        address = 0
        for token in image.read().split():
            if token.startswith("@"):
                address = int(token[1:], 16)
            else:
                memory.write(address, bytes([int(token, 16)]))
                address += 1
    symbols = subprocess.run([cross + "nm", path], check=True, capture_output=True, text=True)
    for line in symbols.stdout.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == "tohost":
            return memory, int(fields[0], 16)
    raise ConvertError("the ELF has no tohost symbol")


class Memory:
    def __init__(self, ranges):
        self.ranges = [(base, bytearray(size)) for (base, size) in ranges]

    def locate(self, paddr, size):
        for (base, data) in self.ranges:
            if base <= paddr and paddr + size <= base + len(data):
                return data, paddr - base
        raise ConvertError(f"physical address {paddr:#x} is outside RAM")

    def write(self, paddr, raw):
        (data, start) = self.locate(paddr, len(raw))
        data[start : start + len(raw)] = raw

    def read64(self, paddr):
        (data, start) = self.locate(paddr, 8)
        return int.from_bytes(data[start : start + 8], "little")


def translate(memory, satp, vaddr):
    """Walk Sv39 or Sv48 tables for a data access by S or U."""
    mode = satp >> 60
    if mode == 0:
        return vaddr
    levels = {8: 3, 9: 4}.get(mode)
    if levels is None:
        raise ConvertError(f"satp mode {mode} is not handled")
    table = (satp & ((1 << 44) - 1)) << 12
    for level in range(levels - 1, -1, -1):
        index = (vaddr >> (12 + 9 * level)) & 0x1FF
        pte = memory.read64(table + 8 * index)
        if not pte & 1:
            raise ConvertError(f"store to unmapped address {vaddr:#x}")
        if pte & 0xA:
            low_bits = 12 + 9 * level
            frame = ((pte >> 10) << 12) & ~((1 << low_bits) - 1)
            return frame | (vaddr & ((1 << low_bits) - 1))
        table = (pte >> 10) << 12
    raise ConvertError(f"no leaf entry for {vaddr:#x}")


def parse_commit_fields(text):
    """Split the tail of a commit line into register writes and memory accesses."""
    writes = []
    stores = []
    tokens = text.split()
    position = 0
    while position < len(tokens):
        token = tokens[position]
        if token == "mem":
            address = int(tokens[position + 1], 16)
            position += 2
            if position < len(tokens) and tokens[position].startswith("0x"):
                value = tokens[position][2:]
                if len(value) not in (2, 4, 8, 16):
                    raise ConvertError(f"store data {value} has an odd width")
                stores.append((address, len(value) // 2, int(value, 16)))
                position += 1
            continue
        if REG_RE.match(token) or CSR_RE.match(token):
            if position + 1 >= len(tokens) or not tokens[position + 1].startswith("0x"):
                raise ConvertError(f"register write {token} has no value")
            writes.append((token, int(tokens[position + 1], 16)))
            position += 2
            continue
        raise ConvertError(f"unknown commit field {token}")
    return writes, stores


class Converter:
    def __init__(self, memory, tohost):
        self.memory = memory
        self.tohost = tohost
        self.records = []
        self.regs = [0] * 32
        self.priv = 3
        self.mstatus = 0
        self.medeleg = 0
        self.satp = 0
        self.started = False
        self.finished = False
        self.pending_trap = None
        self.counts = {"I": 0, "S": 0, "T": 0, "X": 0, "P": 0, "V": 0}

    def emit(self, record):
        self.records.append(record)
        self.counts[record[0]] += 1

    def flush_trap(self):
        if self.pending_trap is None:
            return
        (cause, epc, tval) = self.pending_trap
        self.pending_trap = None
        target = 3
        if self.priv <= 1 and (self.medeleg >> cause) & 1:
            target = 1
        if target == 3:
            mpp_mask = 3 << MSTATUS_MPP_SHIFT
            self.mstatus = (self.mstatus & ~mpp_mask) | (self.priv << MSTATUS_MPP_SHIFT)
        else:
            self.mstatus = (self.mstatus & ~MSTATUS_SPP) | (MSTATUS_SPP if self.priv == 1 else 0)
        self.priv = target
        self.emit(f"T {cause:x} {epc:016x} {tval:016x} {target:x}")

    def data_priv(self):
        if self.priv == 3 and self.mstatus & MSTATUS_MPRV:
            return (self.mstatus >> MSTATUS_MPP_SHIFT) & 3
        return self.priv

    def commit(self, priv, pc, bits_text, tail):
        bits = int(bits_text, 16)
        if not self.started:
            if pc != RESET_PC:
                self.track_registers(parse_commit_fields(tail)[0])
                return
            self.started = True
        self.flush_trap()
        if priv != self.priv:
            raise ConvertError(f"pc {pc:#x}: Spike runs it in privilege {priv}, tracking says {self.priv}")

        if len(bits_text) == 4:
            self.emit(f"I {pc:016x} {bits:04x} {priv:x}")
        elif len(bits_text) == 8:
            self.emit(f"I {pc:016x} {bits:08x} {priv:x}")
        else:
            raise ConvertError(f"pc {pc:#x}: instruction {bits_text} is neither 16 nor 32 bits")

        (writes, stores) = parse_commit_fields(tail)
        for (vaddr, size, value) in stores:
            if self.data_priv() == 3:
                paddr = vaddr
            else:
                paddr = translate(self.memory, self.satp, vaddr)
            if paddr == self.tohost:
                if value != 1:
                    raise ConvertError(f"the program failed with exit code {value >> 1:#x}")
                self.finished = True
                return
            self.memory.write(paddr, value.to_bytes(size, "little"))
            self.emit(f"S {paddr:016x} {size:x} {value:0{2 * size}x}")

        # xRET takes the privilege from mstatus as it was before the instruction
        if bits == INSN_MRET:
            self.priv = (self.mstatus >> MSTATUS_MPP_SHIFT) & 3
        elif bits == INSN_SRET:
            self.priv = 1 if self.mstatus & MSTATUS_SPP else 0

        satp_written = self.track_registers(writes)
        if satp_written:
            self.emit(f"P {self.satp:016x}")
        if len(bits_text) == 8 and bits & 0xFE007FFF == 0x12000073:
            rs1 = (bits >> 15) & 31
            rs2 = (bits >> 20) & 31
            self.emit(f"V {self.regs[rs1]:016x} {self.regs[rs2]:016x}")
        if bits in (INSN_MRET, INSN_SRET):
            self.emit(f"X {self.priv:x}")

    def track_registers(self, writes):
        satp_written = False
        for (name, value) in writes:
            match = REG_RE.match(name)
            if match:
                if match.group(1) == "x":
                    self.regs[int(match.group(2))] = value
                continue
            csr = int(CSR_RE.match(name).group(1))
            if csr == CSR_MSTATUS:
                self.mstatus = value
            elif csr == CSR_MEDELEG:
                self.medeleg = value
            elif csr == CSR_SATP:
                self.satp = value
                satp_written = True
        self.regs[0] = 0
        return satp_written

    def run(self, lines):
        for (number, line) in enumerate(lines, 1):
            line = line.rstrip("\n")
            if self.finished:
                break
            try:
                self.step(line)
            except ConvertError as error:
                raise ConvertError(f"log line {number}: {error}") from None
        if not self.finished:
            raise ConvertError("the log ends before the exit-device store")

    def step(self, line):
        match = COMMIT_RE.match(line)
        if match:
            self.commit(int(match.group(1)), int(match.group(2), 16), match.group(3), match.group(4))
            return
        match = EXCEPTION_RE.match(line)
        if match:
            if not self.started:
                raise ConvertError("exception before the reset vector")
            self.flush_trap()
            if match.group(1) not in CAUSES:
                raise ConvertError(f"unknown exception {match.group(1)}")
            self.pending_trap = (CAUSES[match.group(1)], int(match.group(2), 16), 0)
            return
        match = TVAL_RE.match(line)
        if match:
            if self.pending_trap is None:
                raise ConvertError("tval without an exception")
            (cause, epc, _tval) = self.pending_trap
            self.pending_trap = (cause, epc, int(match.group(1), 16))
            return
        if DISASM_RE.match(line) or SYMBOL_RE.match(line):
            return
        raise ConvertError(f"unrecognized line: {line}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--elf", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--mem", required=True, help="memory image to write")
    parser.add_argument("--trace", required=True, help="commit trace to write")
    parser.add_argument("--header", required=True, help="first line of both outputs")
    parser.add_argument("--cross", default="riscv64-unknown-elf-", help="binutils prefix")
    parser.add_argument("--ram", default=RAM_DEFAULT, help="memory ranges as given to spike -m")
    args = parser.parse_args()

    try:
        (memory, tohost) = load_elf(args.elf, args.cross, parse_ranges(args.ram))

        with open(args.mem, "w") as handle:
            handle.write(args.header + "\n")
            for (base, data) in memory.ranges:
                for offset in range(0, len(data), 8):
                    word = int.from_bytes(data[offset : offset + 8], "little")
                    if word:
                        handle.write(f"{base + offset:016x} {word:016x}\n")

        converter = Converter(memory, tohost)
        with open(args.log) as handle:
            converter.run(handle)
    except ConvertError as error:
        sys.exit(f"trace_convert: {args.log}: {error}")

    with open(args.trace, "w") as handle:
        handle.write(args.header + "\n")
        for record in converter.records:
            handle.write(record + "\n")
    summary = " ".join(f"{kind}={count}" for (kind, count) in converter.counts.items())
    print(f"trace_convert: {args.trace}: {summary}")


if __name__ == "__main__":
    main()
