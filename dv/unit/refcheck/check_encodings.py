#!/usr/bin/env python3
"""Assembles the mnemonic of every directed decode case and compares the hex."""

import os
import re
import shutil
import subprocess
import sys
import tempfile

CASE = re.compile(r"\b(dcase|ccase)\(\s*\"([^\"]*)\",\s*(32|16)'h([0-9a-fA-F]+)")
LISTING = re.compile(r"^\s*(\d+)\s+\S+\s+([0-9A-Fa-f]+)\s")
MARCH = "rv64imafdc_zicsr_zifencei_zihintpause"


def cases(text):
    """(mnemonic, width, hex) of every case written as plain assembly."""
    found = []
    for match in CASE.finditer(text):
        name = match.group(2)
        if "=" in name or "(hint)" in name:
            continue
        found.append((name, int(match.group(3)), int(match.group(4), 16)))
    return found


def assemble(lines, compressed, workdir):
    """Encoding of each line, in order."""
    tool = shutil.which("riscv64-unknown-elf-as")
    if tool is None:
        raise RuntimeError("riscv64-unknown-elf-as not found")
    source = os.path.join(workdir, "cases.s")
    listing = os.path.join(workdir, "cases.lst")
    with open(source, "w", encoding="ascii") as handle:
        if not compressed:
            handle.write(".option norvc\n")
        for line in lines:
            handle.write(line + "\n")
    subprocess.run([tool, f"-march={MARCH}", "-mno-relax", f"-al={listing}", "-o",
                    os.path.join(workdir, "cases.o"), source], check=True)
    first = 2 if not compressed else 1
    words = {}
    with open(listing, encoding="ascii", errors="replace") as handle:
        for row in handle:
            match = LISTING.match(row)
            if match:
                data = bytes.fromhex(match.group(2))
                words[int(match.group(1))] = int.from_bytes(data, "little")
    result = []
    for number in range(len(lines)):
        line_number = first + number
        if line_number not in words:
            raise RuntimeError(f"no encoding listed for '{lines[number]}'")
        result.append(words[line_number])
    return result


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else os.path.join(
        os.path.dirname(os.path.abspath(__file__)), "lth_refcheck_cases_pkg.sv")
    with open(path, encoding="ascii") as handle:
        found = cases(handle.read())
    if not found:
        print("encodings: no case found")
        return 1
    failed = 0
    with tempfile.TemporaryDirectory() as workdir:
        for width in (32, 16):
            group = [case for case in found if case[1] == width]
            encoded = assemble([case[0] for case in group], width == 16, workdir)
            for (name, _, written), assembled in zip(group, encoded):
                if written != assembled:
                    failed += 1
                    print(f"MISMATCH encoding '{name}': written {written:0{width // 4}x}, "
                          f"assembler {assembled:0{width // 4}x}")
    print(f"encodings: {len(found) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
