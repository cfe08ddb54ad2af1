"""Run a unit model over per-cycle stimulus and write its vectors."""

import os

import pkg
from vecfile import write_text

SCRIPT = "dv/model/hrx_model.py"


def run(model, stimulus, inputs, outputs, path, notes=(), compare=None):
    """inputs and outputs are lists of (port, kind); compare(cycle, port) may
    return False to leave an output uncompared in that cycle."""
    lines = [f"# {note}" for note in notes]
    columns = [name for name, _ in inputs] + [name for name, _ in outputs]
    kinds = dict(inputs + outputs)
    lines.append("# widths: " + " ".join(str(pkg.width(kinds[c])) for c in columns))
    lines.append("# columns: " + " ".join(columns))
    results = []
    for cycle, inp in enumerate(stimulus):
        out = model.step(inp)
        results.append(out)
        tokens = []
        for name, kind in inputs:
            tokens.append(format(pkg.pack(kind, inp[name]), "x"))
        for name, kind in outputs:
            if out[name] is None or (compare is not None and not compare(cycle, name)):
                tokens.append("-")
            else:
                tokens.append(format(pkg.pack(kind, out[name]), "x"))
        lines.append(" ".join(tokens))
    write_text(path, SCRIPT, lines)
    return results


def case_path(out, unit, case, symbols):
    return os.path.join(out, unit, f"{case}_s{symbols}.vec")
