#!/usr/bin/env python3
"""Show that a planted fault leaves its module's elaborated netlist unchanged."""

import argparse
import csv
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

import run

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent


def netlist(tree, path, top, out):
    script = out.with_suffix(".ys")
    script.write_text(
        f"read_verilog -sv -I{tree / 'rtl'} {tree / path}\n"
        f"hierarchy -top {top}\n"
        "proc\nopt -full\nopt_clean -purge\n"
        f"write_rtlil {out}\n")
    result = subprocess.run(["yosys", "-q", str(script)], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"same_netlist: yosys failed on {tree / path}\n{result.stderr}")
    # Source locations name the tree, so they are taken out before the compare.
    kept = [line.replace(str(tree), "TREE") for line in out.read_text().splitlines()
            if not line.lstrip().startswith(("attribute", "#"))]
    return "\n".join(kept)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--top", required=True, help="module of the row's file")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    args = parser.parse_args()

    with args.table.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = [row for row in csv.DictReader(lines, delimiter="\t") if row["id"] == args.id]
    if len(rows) != 1:
        sys.exit(f"same_netlist: {args.id} is not one row of {args.table}")
    row = rows[0]

    with tempfile.TemporaryDirectory() as scratch:
        scratch = Path(scratch)
        gold, gate = scratch / "gold", scratch / "gate"
        for tree in (gold, gate):
            tree.mkdir()
            shutil.copytree(ROOT / "rtl", tree / "rtl")
        applied, note = run.apply_row(gate, row)
        if not applied:
            sys.exit(f"same_netlist: {args.id} not planted ({note})")
        before = netlist(gold, row["file"], args.top, scratch / "gold.il")
        after = netlist(gate, row["file"], args.top, scratch / "gate.il")

    if before != after:
        print(f"{args.id}: the elaborated netlists differ")
        return 1
    print(f"{args.id}: the elaborated netlist of {args.top} is the same with and without the fault")
    return 0


if __name__ == "__main__":
    sys.exit(main())
