#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines of the unit RTL with shuf, half of them control and half
datapath, applies the first operator of a fixed list that fits each line and
appends the rows to table.tsv. Rows are never rewritten, later draws only add.
run: applies each enabled row to a copy of the RTL and runs its test there.
A mutant is killed when the test fails; a build error is reported apart and
counts as no kill.
"""

import argparse
import os
import random
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "table.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Operators, tried in this order on a line; the first that matches is used.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (">>>", ">>"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|epoch|lock|hold|enable|en|load|commit|arm|"
    r"timer|count|pending|busy|swap|req|ready|event|gear)\w*", re.IGNORECASE)

UNIT_TEST = {
    "tiadc": "unit_tiadc",
    "ffe": "unit_ffe",
    "mlse": "unit_mlse",
    "lvl": "unit_lvl",
    "pd": "unit_pd",
    "lf": "unit_lf",
    "seq": "unit_seq",
    "out": "unit_out",
    "csr": "unit_csr",
    "adapt": "unit_adapt",
    "mon": "unit_mon",
}


def rtl_files():
    with open(os.path.join(ROOT, "rtl", "hrx_files.f")) as handle:
        names = [line.strip() for line in handle if line.strip()]
    return [name for name in names
            if name.split("/")[1] in UNIT_TEST and not name.endswith("_checker.sv")]


def candidate_lines(only=None):
    control, data = [], []
    for name in rtl_files():
        if only and name not in only:
            continue
        with open(os.path.join(ROOT, name)) as handle:
            formal = False
            for number, text in enumerate(handle, start=1):
                code = text.split("//")[0]
                # Formal-only code is not in the simulated design
                if code.strip().startswith("`ifdef FORMAL"):
                    formal = True
                elif formal and code.strip().startswith("`endif"):
                    formal = False
                if formal:
                    continue
                if not code.strip() or code.strip().startswith(("import", "module", "input", "output", "parameter", "localparam", "`")):
                    continue
                if mutate(text.rstrip("\n")) is None:
                    continue
                entry = f"{name}:{number}"
                (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def shuf(entries, count, seed):
    if not entries:
        return []
    # shuf reads its randomness from this file, so a seeded stream makes the draw repeatable
    source = f"/tmp/hrx_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


NONBLOCKING = re.compile(r"^\s*[\w\.\[\]:\-+' ]+?(<=)")


def mutate(text):
    code = text.split("//")[0]
    # The operator of a nonblocking assignment is not a comparison
    assignment = NONBLOCKING.match(code)
    skip = assignment.start(1) if assignment else -1
    for old, new in OPERATORS:
        position = code.find(old)
        while position >= 0 and (position == skip or (old == ">=" and position + 1 == skip)):
            position = code.find(old, position + 1)
        if position >= 0:
            return old, new, text[:position] + new + text[position + len(old):]
    return None


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = candidate_lines(set(args.files.split(",")) if args.files else None)
    control = [entry for entry in control if tuple(entry.split(":")) not in taken]
    data = [entry for entry in data if tuple(entry.split(":")) not in taken]
    picks = [("control", entry) for entry in shuf(control, args.count // 2, args.seed)]
    picks += [("data", entry) for entry in shuf(data, args.count - len(picks), args.seed + 1)]
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    new_rows = []
    for kind, entry in picks:
        name, number = entry.split(":")
        with open(os.path.join(ROOT, name)) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        old, new, _ = mutate(text)
        unit = name.split("/")[1]
        new_rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": name, "line": number,
                         "class": kind, "old": text.strip(), "new": mutate(text)[2].strip(),
                         "test": UNIT_TEST[unit]})
        next_id += 1
    exists = os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if not exists:
            handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the RTL only.\n")
            handle.write("# Drawn by dv/mutants/hrx_mutants.py draw; rows are only ever added.\n")
            handle.write("#" + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"drew {len(new_rows)} mutants")


def run_one(row, build):
    """Apply one row to a copy of the RTL and run its test; returns the verdict."""
    work = os.path.join(ROOT, build, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(work, "dv"))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved; a unique exact match elsewhere still counts as the line
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone", None
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    env = dict(os.environ, RTL_ROOT=work, JOBS="2")
    unit = row["test"].removeprefix("unit_")
    record = os.path.join(work, "time.txt")
    result = subprocess.run(["/usr/bin/time", "-f", "%e %U %S", "-o", record,
                             "bash", "dv/run_unit.sh", unit, os.path.join(work, "build")],
                            cwd=ROOT, env=env, capture_output=True, text=True)
    output = result.stdout + result.stderr
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(output)
    if "build failed" in output:
        return "build error", read_time(record)
    return ("killed" if result.returncode != 0 else "SURVIVED"), read_time(record)


def read_time(record):
    """Wall and CPU seconds from a time record; its last line holds the figures."""
    try:
        with open(record) as handle:
            wall, user, system = handle.read().split("\n")[-2].split()
        return float(wall), float(user) + float(system)
    except (OSError, ValueError, IndexError):
        return None


def read_equivalent():
    proved = {}
    path = os.path.join(HERE, "equivalent.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, reason = line.split(None, 1)
                    proved[ident] = reason.strip()
    return proved


def run(args):
    rows = read_table()
    units = set(args.units.split(",")) if args.units else None
    rows = [row for row in rows if units is None or row["unit"] in units]
    proved = read_equivalent()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.build), rows))
    killed = failed = 0
    total_wall = total_cpu = 0.0
    for row, (verdict, seconds) in zip(rows, results):
        note = ""
        if verdict == "killed":
            killed += 1
        elif verdict == "SURVIVED" and row["id"] in proved:
            killed += 1
            note = f" (equivalent: {proved[row['id']]})"
        else:
            failed += 1
        timing = ""
        if seconds:
            total_wall += seconds[0]
            total_cpu += seconds[1]
            timing = f" ({seconds[0]:.0f} s wall, {seconds[1]:.0f} s CPU)"
        print(f"{row['id']} {row['unit']:6s} {row['class']:8s} {row['test']}: {verdict}{note}{timing}")
    print(f"mutant times: {total_cpu:.0f} s of CPU, {total_wall:.0f} s summed wall")
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--files", default="", help="draw only from these files")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
