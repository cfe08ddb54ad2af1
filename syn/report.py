"""Per-unit synthesis summary; a missing or unreadable figure fails."""

import math
import re
import sys
from pathlib import Path

CELL_LINE = re.compile(r"\s+(\d+)\s+([\d.E+-]+|-)\s+(\S+)")
MACRO = re.compile(r"fakeram\w+")
INSTANCE_LINE = re.compile(r"\s+(\d+)\s+(hrx_\w+|fakeram\w+)")
STA_KEYS = ("slack", "startpoint", "endpoint", "tns")
LIB_WARNING = re.compile(r"Warning 1212: \S+\.lib line \d+, timing group from output port\.$")


def read_stat(text):
    """Cell table of the top module, checked line by line against its totals."""
    lines = text.splitlines()
    head = [i for i, line in enumerate(lines) if re.fullmatch(r"\s+\d+\s+\S+\s+cells", line)]
    area = re.findall(r"Chip area for (?:top )?module .*?:\s+([\d.]+)", text)
    if len(head) != 1 or len(area) != 1:
        raise ValueError("stat.txt: no single cell table and chip area")
    total = int(lines[head[0]].split()[0])
    cells = {}
    for line in lines[head[0] + 1 :]:
        if not line.strip():
            break
        match = CELL_LINE.fullmatch(line)
        if not match:
            raise ValueError(f"stat.txt: unparsed line {line.strip()!r}")
        cells[match[3]] = (int(match[1]), match[2])
    if sum(count for count, _ in cells.values()) != total:
        raise ValueError("stat.txt: cell lines do not add up to the total")
    units = {name: count for name, (count, cell_area) in cells.items() if name.startswith("hrx_")}
    macros = {name: count for name, (count, cell_area) in cells.items() if MACRO.fullmatch(name)}
    if any(cells[name][1] != "-" for name in units) or any(
        cell_area == "-" for name, (_, cell_area) in cells.items() if name not in units
    ):
        raise ValueError("stat.txt: a library cell or macro without area, or a unit with one")
    return total - sum(units.values()) - sum(macros.values()), float(area[0]), units, macros


def read_sta(unit_dir):
    fields = {}
    for line in (unit_dir / "sta.txt").read_text().splitlines():
        key, _, value = line.partition(" ")
        if key not in STA_KEYS or key in fields or not value.strip():
            raise ValueError(f"sta.txt: unparsed line {line!r}")
        fields[key] = value.strip()
    slack, tns = float(fields["slack"]), float(fields["tns"])
    if not (math.isfinite(slack) and math.isfinite(tns)):
        raise ValueError("sta.txt: no constrained path")
    for name in ("timing.txt", "endpoints.txt"):
        if not re.search(r"\((MET|VIOLATED)\)", (unit_dir / name).read_text()):
            raise ValueError(f"{name}: no path section")
    # The only message allowed is the library's own warning about output timing groups
    messages = [line for line in (unit_dir / "sta.log").read_text().splitlines() if not LIB_WARNING.match(line)]
    if messages:
        raise ValueError(f"sta.log: {messages[0]}")
    return slack, tns, fields["startpoint"], fields["endpoint"]


def listing(counts):
    return ", ".join(f"{count} {name}" for name, count in counts.items()) or "-"


def figures(unit_dir):
    cells, area, units, macros = read_stat((unit_dir / "stat.txt").read_text())
    slack, tns, start, end = read_sta(unit_dir)
    return {
        "cells": cells,
        "area": area,
        "macros": sum(macros.values()),
        "units": listing({**units, **macros}),
        "slack": slack,
        "tns": tns,
        "path": f"{start} -> {end}",
    }


def read_instances(path):
    """Instances of other units and of macros in one unit, from its elaboration."""
    text = path.read_text()
    if len(re.findall(r"^=== \S+ ===$", text, re.M)) != 1:
        raise ValueError(f"{path.name}: no single module")
    return {match[2]: int(match[1]) for match in INSTANCE_LINE.finditer(text)}


def lane(out, table):
    """Whole lane: every unit's own cells and area times its instances under top."""
    instances = {}
    for unit in table:
        try:
            instances[f"hrx_{unit}"] = read_instances(out / "instances" / f"{unit}.txt")
        except (OSError, ValueError) as error:
            raise ValueError(f"instances of {unit}: {error}") from error

    # Instance count of every unit, from the top down
    count = {}

    def visit(module, number):
        count[module] = count.get(module, 0) + number
        for child, child_number in instances[module].items():
            if MACRO.fullmatch(child):
                continue
            if child not in instances:
                raise ValueError(f"{module} instances {child}, which is not a unit of the table")
            visit(child, number * child_number)

    if "hrx_top" not in instances:
        raise ValueError("top is not a unit of the table")
    visit("hrx_top", 1)

    cells = macros = 0
    area = 0.0
    missing = []
    for module, number in count.items():
        unit = module.removeprefix("hrx_")
        try:
            unit_cells, unit_area, _, unit_macros = read_stat((out / unit / "stat.txt").read_text())
        except (OSError, ValueError):
            missing.append(unit)
            continue
        cells += number * unit_cells
        area += number * unit_area
        macros += number * sum(unit_macros.values())
    counts = ", ".join(f"{number} {module.removeprefix('hrx_')}" for module, number in count.items())
    lines = [
        f"Instances under top: {counts}.",
        f"{'lane':<12}{cells:>10}{area:>12.1f}  {macros} macros",
    ]
    if missing:
        lines[-1] = f"{'lane':<12}{cells:>10}{area:>12.1f}  {macros} macros, partial"
        lines.append(f"missing from the lane: {', '.join(missing)}")
    return lines, not missing


def main():
    if sys.argv[1] == "--lane":
        out = Path(sys.argv[2])
        try:
            lines, complete = lane(out, sys.argv[3:])
        except ValueError as error:
            lines, complete = [f"lane: {error}"], False
        lines.insert(0, "Cells (standard cells) and area (with macros), every unit once per instance.")
        (out / "lane.txt").write_text("\n".join(lines) + "\n")
        print("\n".join(lines))
        return 0 if complete else 1

    out = Path(sys.argv[1])
    failed = []
    lines = [
        "Cells and area exclude the instances of other units, listed under linked. Cells are",
        "standard cells, and the area includes the macros.",
        f"{'unit':<12}{'cells':>10}{'area um2':>12}{'macros':>8}{'slack ps':>10}{'tns ps':>10}"
        f"  {'linked':<24}critical path",
    ]
    for unit in sys.argv[2:]:
        try:
            fig = figures(out / unit)
        except (OSError, KeyError, ValueError) as error:
            failed.append(f"missing {unit}: {error}")
            continue
        lines.append(
            f"{unit:<12}{fig['cells']:>10}{fig['area']:>12.1f}{fig['macros']:>8}{fig['slack']:>10.1f}"
            f"{fig['tns']:>10.1f}  {fig['units']:<24}{fig['path']}"
        )
        if fig["slack"] < 0:
            failed.append(f"negative slack {unit}: {fig['slack']:.1f} ps")
    lines += failed
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
