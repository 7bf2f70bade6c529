#!/usr/bin/env python3
"""Prove a planted fault equivalent with a SymbiYosys miter of the unit and its faulty copy."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(HERE))
import draw  # noqa: E402
import run  # noqa: E402

ROOT = draw.ROOT
PROOFS = HERE / "proofs"


def find_row(rows, name):
    found = [row for row in rows if row["id"] == name]
    if len(found) != 1:
        sys.exit(f"prove: {name} is not one row of the table")
    return found[0]


def faulty_copy(work, row):
    """The row's file with the fault planted and its module renamed with a _fault suffix."""
    tree = work / "planted"
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    applied, note = run.apply_row(tree, row)
    if not applied:
        sys.exit(f"prove: {row['id']} not planted ({note})")
    source = tree / row["file"]
    module = source.stem
    text, count = re.subn(rf"^(\s*module\s+){module}\b", rf"\g<1>{module}_fault",
                          source.read_text(), flags=re.M)
    if count != 1:
        sys.exit(f"prove: module {module} not found once in {row['file']}")
    (work / "fault").mkdir(exist_ok=True)
    (work / "fault" / f"{module}_fault.v").write_text(text)
    shutil.rmtree(tree)
    return note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row whose miter is run")
    parser.add_argument("--plant", default="",
                        help="plant this other row of the same file instead; the miter must then fail")
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    parser.add_argument("--sby", default=os.environ.get("SBY", "sby"))
    args = parser.parse_args()

    rows = draw.read_table(HERE / "mutants.tsv")
    row = find_row(rows, args.id)
    planted = find_row(rows, args.plant) if args.plant else row
    if planted["file"] != row["file"]:
        sys.exit(f"prove: {planted['id']} is not in {row['file']}")
    config = PROOFS / f"{args.id}.sby"
    miter = PROOFS / f"{args.id}_miter.sv"
    for path in (config, miter):
        if not path.is_file():
            sys.exit(f"prove: {path.relative_to(ROOT)} is missing")

    name = f"proof-{args.id}" + (f"-{args.plant}" if args.plant else "")
    work = args.build.resolve() / "mutants" / name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    note = faulty_copy(work, planted)
    shutil.copy(config, work / config.name)
    shutil.copy(miter, work / miter.name)

    # Yosys's abc can hang with a long TMPDIR.
    env = dict(os.environ, TMPDIR="/tmp")
    log = work / "sby.log"
    with log.open("w") as handle:
        code = subprocess.run([args.sby, "-f", "-d", "run", config.name], cwd=work, env=env,
                              stdout=handle, stderr=subprocess.STDOUT).returncode
    status_file = work / "run" / "status"
    status = status_file.read_text().split()[0] if status_file.is_file() else "ERROR"
    where = f" ({note})" if note else ""

    if args.plant:
        if status == "FAIL":
            print(f"{args.id} miter with {args.plant} planted{where}: FAIL as expected, "
                  f"so the miter sees a difference")
            return 0
        print(f"{args.id} miter with {args.plant} planted{where}: {status}, expected FAIL")
        return 1
    if code == 0 and status == "PASS":
        print(f"{args.id}{where}: PASS, the unit and its faulty copy are equivalent")
        return 0
    print(f"{args.id}{where}: {status}, not proved")
    print("".join(log.read_text().splitlines(keepends=True)[-20:]), end="")
    return 1


if __name__ == "__main__":
    sys.exit(main())
