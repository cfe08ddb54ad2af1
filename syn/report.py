"""Per-unit synthesis summary; any missing figure fails."""

import re
import sys
from pathlib import Path


def figures(unit_dir):
    stat = (unit_dir / "stat.txt").read_text()
    sta = (unit_dir / "sta.txt").read_text()
    cells = re.findall(r"^\s*(\d+)\s+\S+\s+cells$", stat, re.M)
    if not cells:
        cells = re.findall(r"Number of cells:\s+(\d+)", stat)
    area = re.findall(r"Chip area for (?:top )?module .*?:\s+([\d.]+)", stat)
    fields = dict(line.split(None, 1) for line in sta.splitlines() if line.strip())
    units = re.findall(r"^\s*(\d+)\s+-\s+(hrx_\w+)$", stat, re.M)
    return {
        "cells": int(cells[-1]) - sum(int(count) for count, _ in units),
        "units": ", ".join(f"{count} {name}" for count, name in units) or "-",
        "area": float(area[-1]),
        "slack": float(fields["slack"]),
        "start": fields["startpoint"].strip(),
        "end": fields["endpoint"].strip(),
    }


def main():
    out = Path(sys.argv[1])
    failed = []
    rows = []
    for unit in sys.argv[2:]:
        try:
            rows.append((unit, figures(out / unit)))
        except (OSError, KeyError, IndexError, ValueError) as error:
            failed.append(f"{unit}: {error!r}")
    lines = [
        "Cells and area exclude the instances of other units, listed under linked.",
        f"{'unit':<12}{'cells':>10}{'area um2':>12}{'slack ps':>10}  {'linked':<24}critical path",
    ]
    for unit, fig in rows:
        lines.append(
            f"{unit:<12}{fig['cells']:>10}{fig['area']:>12.1f}{fig['slack']:>10.1f}"
            f"  {fig['units']:<24}{fig['start']} -> {fig['end']}"
        )
    lines += [f"missing {line}" for line in failed]
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
