#!/usr/bin/env python3
"""Merge the coverage data of the CI runs, report it per unit and check the targets."""
import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
DESIGN_FILE = re.compile(r"^rtl/(?P<unit>[a-z]+)/hrx_[a-z0-9_]+\.sv$")
CHECKER_FILE = re.compile(r"^rtl/[a-z]+/hrx_[a-z0-9_]+_checker\.sv$")


class CheckError(Exception):
    pass


def read_points(path):
    """Points of one verilator_coverage data file: (fields, count)."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise CheckError(f"{path}: not a coverage data file")
        for number, text in enumerate(handle, 2):
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                raise CheckError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def span_lines(fields):
    """Source lines of a line or branch point, as verilator_coverage --write-info gives them."""
    text = fields.get("S")
    if not text:
        return []
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Exclusions: one 'file:line reason' a line; a line without a reason fails."""
    exclusions = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+)\s+(\S.*)$", text)
            if not match:
                raise CheckError(f"{path}:{number}: expected 'file:line reason'")
            name, line, reason = match.group(1), int(match.group(2)), match.group(3)
            if not DESIGN_FILE.match(name) or CHECKER_FILE.match(name):
                raise CheckError(f"{path}:{number}: {name} is not a design file")
            if (name, line) in exclusions:
                raise CheckError(f"{path}:{number}: {name}:{line} listed twice")
            exclusions[(name, line)] = reason
    return exclusions


def expected_runs(build):
    """CI runs that dv/run_tests.sh recorded, with their exit status, and each one's data files."""
    listing = os.path.join(build, "dat", "runs.txt")
    if not os.path.exists(listing):
        raise CheckError(f"{listing} missing: run make test COVERAGE=1 first")
    runs = []
    with open(listing) as handle:
        for text in handle:
            name, status = text.split()
            if name.startswith("unit_"):
                unit = name.removeprefix("unit_")
                bench = os.path.join(ROOT, "dv", "unit", unit, f"hrx_{unit}_tb.sv")
                with open(bench) as source:
                    sized = "parameter int SYMBOLS" in source.read()
                sizes = ["16", "144"] if sized else ["0"]
                files = [f"{name}_s{size}.dat" for size in sizes]
            else:
                files = [f"{name}.dat"]
            runs.append((name, status == "0", [os.path.join(build, "dat", f) for f in files]))
    if not runs:
        raise CheckError(f"{listing} lists no run")
    return runs


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--exclusions", default=os.path.join(HERE, "exclusions.txt"))
    args = parser.parse_args()
    os.chdir(ROOT)
    build = args.build
    problems = []

    # Runs and their data
    runs = expected_runs(build)
    data = []
    for name, passed, files in runs:
        for path in files:
            if os.path.exists(path):
                data.append((name, path))
            elif passed:
                problems.append(f"{name} passed but wrote no coverage data ({path})")
            else:
                print(f"note: {name} failed and wrote no coverage data ({path})")
    if not data:
        raise CheckError("no coverage data")

    # Merge with verilator_coverage, then read the merged points back
    merged = os.path.join(build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + [path for _, path in data], check=True)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(build, "merged.info"), merged],
                   check=True)
    exclusions = read_exclusions(args.exclusions)

    # Lines and branches of the design, summed over every instance and run
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    covers = {}
    for fields, count in read_points(merged):
        name = fields.get("f", "")
        kind = fields.get("t")
        if kind == "user":
            covers.setdefault((name, fields.get("o")), 0)
            covers[(name, fields["o"])] += count
            continue
        if kind not in ("line", "branch") or not DESIGN_FILE.match(name) or CHECKER_FILE.match(name):
            continue
        for line in span_lines(fields):
            line_hits[(name, line)] += count
        if kind == "branch":
            branch_hits[(name, int(fields["l"]), int(fields["n"]), fields.get("o", ""))] += count
    if not line_hits:
        raise CheckError("no design line in the merged data")

    # A design file with processes but no points was never built with coverage
    with open(os.path.join("rtl", "hrx_files.f")) as handle:
        sources = [text.strip() for text in handle if text.strip()]
    measured = {name for name, _ in line_hits}
    for name in sources:
        with open(name) as handle:
            has_logic = re.search(r"\balways(_ff|_comb|_latch)?\b", handle.read())
        if has_logic and name not in measured:
            problems.append(f"{name} has no coverage points in the merged data")

    # Every exclusion must name a line that has coverage points
    excluded_lines = set()
    for (name, line), reason in exclusions.items():
        if (name, line) not in line_hits and not any(
                key[0] == name and key[1] == line for key in branch_hits):
            problems.append(f"exclusion {name}:{line} names a line without coverage points")
        excluded_lines.add((name, line))
    files = {name for name, _ in line_hits}
    for name in sorted(files):
        lines = [key for key in line_hits if key[0] == name]
        if all(key in excluded_lines for key in lines):
            problems.append(f"every line of {name} is excluded, and no file is excluded whole")

    # Figures per unit, with and without exclusions
    # Columns from ``first``: points, hit, points after exclusions, hit after them
    table = defaultdict(lambda: [0, 0, 0, 0, 0, 0, 0, 0])

    def tally(name, line, count, first):
        unit = DESIGN_FILE.match(name).group("unit")
        for key in (unit, "all"):
            row = table[key]
            row[first] += 1
            row[first + 1] += count > 0
            if (name, line) not in excluded_lines:
                row[first + 2] += 1
                row[first + 3] += count > 0

    for (name, line), count in line_hits.items():
        tally(name, line, count, 0)
    for (name, line, _, _), count in branch_hits.items():
        tally(name, line, count, 4)

    report = []
    report.append(f"{'unit':8s} {'lines':>18s} {'lines excl.':>18s} {'branches':>18s} {'branches excl.':>18s}")
    for unit in sorted(key for key in table if key != "all") + ["all"]:
        row = table[unit]
        cells = []
        for total, hit in ((row[0], row[1]), (row[2], row[3]), (row[4], row[5]), (row[6], row[7])):
            cells.append(f"{hit:6d}/{total:<6d} {percent(hit, total):5.1f}%")
        report.append(f"{unit:8s} " + " ".join(f"{cell:>18s}" for cell in cells))
    report.append(f"exclusions: {len(exclusions)} lines ({args.exclusions})")

    # Lines and branches no run reached, outside the exclusions
    missed = os.path.join(build, "missed.txt")
    with open(missed, "w") as handle:
        for (name, line), count in sorted(line_hits.items()):
            if count == 0 and (name, line) not in excluded_lines:
                handle.write(f"line   {name}:{line}\n")
        for (name, line, column, comment), count in sorted(branch_hits.items()):
            if count == 0 and (name, line) not in excluded_lines:
                handle.write(f"branch {name}:{line}:{column} {comment}\n")
    report.append(f"missed lines and branches: {missed}")

    # Cover points and the runs that hit each. Every labelled cover property
    # of the checkers must be in the data, so a checker that no run built
    # cannot drop its points silently.
    for name in sorted(glob.glob("rtl/*/hrx_*_checker.sv")):
        with open(name) as handle:
            labels = re.findall(r"^\s*(c_\w+)\s*:\s*\n?\s*cover\s+property", handle.read(), re.M)
        for label in labels:
            covers.setdefault((name, label), 0)
    if not covers:
        problems.append("no cover point in the merged data")
    hit_by = defaultdict(list)
    for name, path in data:
        for fields, count in read_points(path):
            if fields.get("t") == "user" and count > 0:
                key = (fields.get("f", ""), fields.get("o"))
                if name not in hit_by[key]:
                    hit_by[key].append(name)
    report.append("")
    report.append("cover points")
    for (name, label), count in sorted(covers.items(), key=lambda item: (item[0][0], item[0][1])):
        runs_hit = hit_by.get((name, label), [])
        status = "hit" if count else "MISSED"
        shown = ", ".join(runs_hit[:5]) if runs_hit else "-"
        if len(runs_hit) > 5:
            shown += f" and {len(runs_hit) - 5} more"
        report.append(f"  {label:28s} {status:6s} {count:10d}  {os.path.basename(name)}  {shown}")
        if not count:
            problems.append(f"cover point {label} ({name}) is not hit by any CI run")

    # Targets
    row = table["all"]
    line_figure = percent(row[3], row[2])
    branch_figure = percent(row[7], row[6])
    if line_figure < LINE_TARGET:
        problems.append(f"line coverage {line_figure:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_figure < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_figure:.1f}% is below {BRANCH_TARGET:.0f}%")

    text = "\n".join(report) + "\n"
    with open(os.path.join(build, "report.txt"), "w") as handle:
        handle.write(text)
        for problem in problems:
            handle.write(f"FAIL {problem}\n")
    sys.stdout.write(text)
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}% with exclusions; "
          f"{'PASS' if not problems else 'FAIL'}")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CheckError, OSError, subprocess.CalledProcessError) as error:
        print(f"FAIL coverage: {error}")
        sys.exit(1)
