#!/usr/bin/env python3
"""Draw mutant lines for one unit and append them to mutants.tsv.

Lines are drawn once with shuf from the unit's RTL (checkers excluded), half
from control lines and half from data lines, and each drawn line gets the
first fault from OPERATORS that applies to it, starting at an index chosen
by the seed. Rows are only ever added.
"""
import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))
TABLE = os.path.join(HERE, "mutants.tsv")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed list of one-line faults: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bit-and-to-or", r" & ", " | "),
    ("bit-or-to-and", r" \| ", " & "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
]

CONTROL = re.compile(
    r"valid|ready|squash|state|full|empty|stall|flush|busy|pending|hit|miss|"
    r"count|ptr|_en\b|enable|done|mark|fire|grant|sel"
)
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import|typedef|localparam|parameter|input|output|"
    r"module|endmodule|assert|cover|assume|\$)"
)


def candidates(unit, only_file=None):
    if only_file:
        files = [only_file]
    else:
        unit_dir = os.path.join(ROOT, "rtl", unit)
        files = [os.path.join("rtl", unit, name) for name in sorted(os.listdir(unit_dir))
                 if name.endswith(".sv") and not name.endswith("_checker.sv")]
    rows = []
    for rel in files:
        with open(os.path.join(ROOT, rel)) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0]
                if SKIP.match(text) or "lint_" in text:
                    continue
                if any(re.search(p, code) for _, p, _ in OPERATORS):
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((rel, number, kind, text.rstrip("\n")))
    return rows


def shuf(items, seed):
    """Order items with coreutils shuf and a fixed random source."""
    source = f"/tmp/lth_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    listing = "\n".join(str(i) for i in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input=listing, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in result.stdout.split()]


def mutate(text, start):
    code, sep, comment = text.partition("//")
    for k in range(len(OPERATORS)):
        name, pattern, repl = OPERATORS[(start + k) % len(OPERATORS)]
        if re.search(pattern, code):
            return name, re.sub(pattern, repl, code, count=1) + sep + comment
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", required=True)
    # A unit that shares its folder with others draws from its own file
    parser.add_argument("--file", help="RTL file to draw from, relative to the root")
    args = parser.parse_args()

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle][1:]
    taken = {(row[2], row[3]) for row in existing}
    next_id = 1 + max([int(row[0][1:]) for row in existing] or [0])

    pool = [c for c in candidates(args.unit, args.file) if (c[0], str(c[1])) not in taken]
    control = shuf([c for c in pool if c[2] == "control"], args.seed)
    data = shuf([c for c in pool if c[2] == "data"], args.seed + 1)
    wanted_control = (args.count + 1) // 2
    picked = control[:wanted_control] + data[:args.count - wanted_control]
    if len(picked) < args.count:
        picked += (control[wanted_control:] + data[args.count - wanted_control:])[
            :args.count - len(picked)]

    new_rows = []
    for k, (rel, number, kind, text) in enumerate(picked):
        name, new = mutate(text, args.seed + k)
        if name is None:
            continue
        new_rows.append([f"M{next_id:02d}", args.unit, rel, str(number), kind,
                         text.strip(), new.strip(), args.test])
        next_id += 1

    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if write_header:
            handle.write(HEADER)
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    for row in new_rows:
        print("\t".join(row))
    return 0


if __name__ == "__main__":
    sys.exit(main())
