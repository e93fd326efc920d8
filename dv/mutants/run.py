#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and run its test.

A mutant is killed when its test fails (the testbench's checks or its cycle
watchdog). A build failure (test exit code 3) or a wall-clock time-out is
not a kill. Units listed in units_in_ci.txt are run; a survivor fails the
run unless waivers.tsv gives its reason.
"""
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))
BUILD = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))
WALL_SECONDS = int(os.environ.get("MUTANT_TIMEOUT", "600"))


def read_tsv(name):
    path = os.path.join(HERE, name)
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip()]
    return [line.split("\t") for line in lines[1:] if not line.startswith("#")]


def run_one(row):
    ident, unit, rel, number, _, old, new, test = row[:8]
    work = os.path.join(BUILD, "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(work, part),
                        ignore=shutil.ignore_patterns("build"))
    target = os.path.join(work, rel)
    with open(target) as handle:
        lines = handle.readlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # The line may have moved: take its one exact match in the file
        matches = [k for k, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            return ident, "LINE-GONE", ""
        index = matches[0]
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + new + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    # Mutants run JOBS at a time, so each builds with one job
    env = dict(os.environ, BUILD_DIR=os.path.join(work, "build"), SEEDS="1",
               MUTANT=ident, JOBS="1")
    try:
        proc = subprocess.run([os.path.join(work, test)], cwd=work, env=env,
                              capture_output=True, text=True,
                              timeout=WALL_SECONDS)
    except subprocess.TimeoutExpired:
        return ident, "TIMEOUT", "wall-clock limit, not a kill"
    tail = (proc.stdout + proc.stderr).strip().splitlines()[-1:] or [""]
    if proc.returncode == 0:
        return ident, "SURVIVED", tail[0]
    if proc.returncode == 3:
        return ident, "NO-BUILD", tail[0]
    return ident, "KILLED", tail[0]


def main():
    rows = read_tsv("mutants.tsv")
    units = {r[0] for r in read_tsv("units_in_ci.txt")}
    waived = {r[0]: r[1] for r in read_tsv("waivers.tsv")}
    chosen = [r for r in rows if r[1] in units]
    if len(sys.argv) > 1:
        chosen = [r for r in rows if r[0] in sys.argv[1:]]
    if not chosen:
        print("mutants: no mutant selected")
        return 1
    jobs = int(os.environ.get("JOBS", "2"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(run_one, chosen))
    os.makedirs(os.path.join(BUILD, "mutants"), exist_ok=True)
    failed = False
    with open(os.path.join(BUILD, "mutants", "results.tsv"), "w") as out:
        for ident, verdict, note in results:
            out.write(f"{ident}\t{verdict}\t{note}\n")
            if verdict == "SURVIVED" and ident in waived:
                verdict = "SURVIVED (waived: " + waived[ident] + ")"
            elif verdict != "KILLED":
                failed = True
            print(f"mutant {ident}: {verdict}  {note}")
    killed = sum(1 for _, v, _ in results if v == "KILLED")
    print(f"mutants: {killed} of {len(results)} killed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
