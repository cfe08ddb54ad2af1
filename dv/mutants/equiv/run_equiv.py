#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the original RTL with SymbiYosys."""

import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
TABLE = os.path.join(os.path.dirname(HERE), "table.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Mutants with a proof, each proved by dv/mutants/equiv/<id>.sby
PROOFS = ["M07", "M10", "M24"]


def table_row(mutant):
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            row = dict(zip(COLUMNS, line.rstrip("\n").split("\t")))
            if row["id"] == mutant:
                return row
    raise SystemExit(f"{mutant}: no such row in {TABLE}")


def mutated_source(row):
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            raise SystemExit(f"{row['id']} {row['file']}:{row['line']}: line gone or ambiguous")
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"

    # The mutant sits beside the original in one design, so it gets its own name
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    pattern = re.compile(rf"^module {module}\b")
    renamed = [number for number, text in enumerate(lines) if pattern.match(text)]
    if len(renamed) != 1:
        raise SystemExit(f"{row['id']}: module {module} not found once in {row['file']}")
    lines[renamed[0]] = pattern.sub(f"module {module}_mutant", lines[renamed[0]])
    return f"{module}_mutant.sv", "".join(lines)


def prove(mutant, build):
    row = table_row(mutant)
    name, text = mutated_source(row)
    work = os.path.join(ROOT, build, "equiv", mutant)
    shutil.rmtree(work, ignore_errors=True)
    sby = os.path.join(HERE, f"{mutant.lower()}.sby")
    setup = subprocess.run(["sby", "-f", "--setup", "-d", work, sby], cwd=ROOT,
                           capture_output=True, text=True)
    if setup.returncode != 0:
        print(setup.stdout + setup.stderr)
        return "setup error"
    with open(os.path.join(work, "src", name), "w") as handle:
        handle.write(text)
    record = os.path.join(work, "time.txt")
    result = subprocess.run(["/usr/bin/time", "-f", "%e %U %S", "-o", record, "sby", work],
                            cwd=ROOT, capture_output=True, text=True)
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status = os.path.join(work, "status")
    verdict = open(status).read().split()[0] if os.path.exists(status) else "ERROR"
    if result.returncode != 0 and verdict == "PASS":
        verdict = "ERROR"
    return verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutants", nargs="*", default=PROOFS)
    parser.add_argument("--build", default="build")
    args = parser.parse_args()
    passed = failed = 0
    for mutant in args.mutants:
        verdict = prove(mutant, args.build)
        timing = ""
        record = os.path.join(ROOT, args.build, "equiv", mutant, "time.txt")
        if os.path.exists(record):
            wall, user, system = open(record).read().split("\n")[-2].split()
            timing = f", {float(wall):.0f} s wall, {float(user) + float(system):.0f} s CPU"
        print(f"{mutant}: {verdict} ({os.path.join(args.build, 'equiv', mutant)}{timing})")
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
