#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(HERE))
import draw  # noqa: E402

ROOT = draw.ROOT
MAX_WAIVERS = 2
PROOF = re.compile(r"^proved\b.*?\bmake (mutant-proof-\w+)")
RESULT_COLUMNS = ["id", "unit", "test", "status", "seconds", "ci", "waiver", "note"]
DEFAULT_CHECK = "slang --quiet --single-unit --timescale 1ns/1ps -Irtl -f {flist} --top tb"


def unescape(text):
    out = []
    index = 0
    while index < len(text):
        if text[index] == "\\" and index + 1 < len(text):
            out.append("\t" if text[index + 1] == "t" else text[index + 1])
            index += 2
        else:
            out.append(text[index])
            index += 1
    return "".join(out)


# WORK COPIES

def prepare_copy(root, work):
    """A tree whose rtl/ is a private copy and whose other entries point at the source."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(root / "rtl", work / "rtl")
    for entry in root.iterdir():
        if entry.name in ("rtl", ".git"):
            continue
        (work / entry.name).symlink_to(entry)


def apply_row(work, row):
    """Plant one fault. Returns (applied, note)."""
    path = work / row["file"]
    if not path.is_file():
        return False, "file gone"
    old = unescape(row["old"])
    new = unescape(row["new"])
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    note = ""
    if not (1 <= number <= len(lines) and lines[number - 1].strip() == old):
        # A line that only moved is still the same fault.
        matches = [index for index, text in enumerate(lines, start=1) if text.strip() == old]
        if len(matches) != 1:
            return False, "line gone" if not matches else f"old text on {len(matches)} lines"
        number = matches[0]
        note = f"moved to line {number}"
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    ending = text[len(text.rstrip("\r\n")):]
    lines[number - 1] = indent + new + ending
    path.write_text("".join(lines))
    return True, note


# COMMANDS

def run_command(command, cwd, log, timeout):
    """Run in its own process group, so that a time-out ends the whole test."""
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=10)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            code = None
            timed_out = True
    return code, timed_out, time.monotonic() - start


def check_commands(template, flists):
    if not template:
        return []
    return [shlex.split(template.format(flist=flist)) for flist in flists]


def run_checks(commands, work, timeout):
    for index, command in enumerate(commands):
        code, _, _ = run_command(command, work, work / f"check{index}.log", timeout)
        if code != 0:
            return False
    return True


def proof_target(row):
    """The make target of a row proved equivalent, or None for a plain waiver."""
    match = PROOF.match(unescape(row.get("waiver", "") or ""))
    return match.group(1) if match else None


def is_waiver(row):
    return bool(row.get("waiver")) and proof_target(row) is None


def test_command(args, unit):
    command = [args.make, "--no-print-directory", f"test-{unit}", "BUILD=out"]
    command += args.make_var
    return command


def build_error_in(work, unit, pattern):
    if not pattern:
        return False
    # Logs are read a line at a time, because a failing test can write gigabytes.
    expression = re.compile(pattern)
    for log in [work / "make.log", *(work / "out" / "unit" / unit).rglob("*.log")]:
        with log.open(errors="replace") as handle:
            if any(expression.search(line) for line in handle):
                return True
    return False


def tidy(work, unit):
    """Keep the logs of a run and drop its compiled model."""
    for folder in (work / "out" / "unit" / unit).rglob("obj*"):
        if folder.is_dir():
            shutil.rmtree(folder, ignore_errors=True)


# CAMPAIGN

class Campaign:
    def __init__(self, args, rows, flists):
        self.args = args
        self.rows = rows
        self.flists = flists
        self.results = {}
        self.baseline = {}
        self.lock = threading.Lock()
        self.root = args.root.resolve()
        self.work_root = args.build.resolve() / "mutants"

    def run_baseline(self, unit):
        work = self.work_root / f"base-{unit}"
        prepare_copy(self.root, work)
        commands = check_commands(self.args.check, self.flists[unit])
        check_ok = run_checks(commands, work, 600) if commands else None
        code, timed_out, seconds = run_command(
            test_command(self.args, unit), work, work / "make.log", self.args.timeout or 3600)
        tidy(work, unit)
        result = {"passed": code == 0 and not timed_out, "seconds": seconds,
                  "check": check_ok}
        with self.lock:
            self.baseline[unit] = result
        state = "passes" if result["passed"] else "FAILS"
        print(f"baseline {unit}: test-{unit} {state} in {seconds:.0f} s"
              + ("" if check_ok is not False else ", build check fails and is skipped"),
              flush=True)

    def timeout_for(self, unit):
        if self.args.timeout:
            return self.args.timeout
        return max(self.args.min_timeout, self.args.timeout_factor * self.baseline[unit]["seconds"])

    def run_row(self, row):
        unit = row["unit"]
        work = self.work_root / row["id"]
        base = self.baseline[unit]
        result = {"seconds": 0.0, "note": ""}
        if not base["passed"]:
            result.update(status="not run", note=f"test-{unit} fails without the fault")
            return self.record(row, result)

        prepare_copy(self.root, work)
        applied, note = apply_row(work, row)
        result["note"] = note
        if not applied:
            result["status"] = "line gone"
            return self.record(row, result)

        commands = check_commands(self.args.check, self.flists[unit])
        if commands and base["check"] and not run_checks(commands, work, 600):
            result["status"] = "build error"
            return self.record(row, result)

        code, timed_out, seconds = run_command(
            test_command(self.args, unit), work, work / "make.log", self.timeout_for(unit))
        result["seconds"] = seconds
        if timed_out:
            result["status"] = "time-out"
        elif code == 0:
            result["status"] = "survived"
            target = proof_target(row)
            if target:
                result["status"], result["note"] = self.run_proof(row, target, result["note"])
            elif is_waiver(row):
                result["status"] = "waived"
        elif build_error_in(work, unit, self.args.build_error_pattern):
            result["status"] = "build error"
        else:
            result["status"] = "killed"
        if not self.args.keep:
            tidy(work, unit)
        return self.record(row, result)

    def run_proof(self, row, target, note):
        """A survivor with a proof counts only when the proof passes in this run."""
        command = [self.args.make, "--no-print-directory", target,
                   f"BUILD={self.args.build.resolve()}"]
        log = self.work_root / row["id"] / "proof.log"
        code, timed_out, seconds = run_command(command, self.root, log, self.args.proof_timeout)
        words = [note] if note else []
        if code == 0 and not timed_out:
            words.append(f"{target} passes in {seconds:.0f} s")
            return "proved", ", ".join(words)
        words.append(f"{target} " + ("timed out" if timed_out else "fails"))
        return "survived", ", ".join(words)

    def record(self, row, result):
        waiver = unescape(row.get("waiver", "") or "")
        ci = row["unit"] in self.args.ci_units
        entry = {
            "id": row["id"], "unit": row["unit"], "test": row["test"],
            "status": result["status"], "seconds": f"{result['seconds']:.1f}",
            "ci": "yes" if ci else "no", "waiver": waiver, "note": result["note"],
        }
        with self.lock:
            self.results[row["id"]] = entry
            self.write_results()
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: "
              f"{entry['status']} ({entry['seconds']} s){' ' + entry['note'] if entry['note'] else ''}",
              flush=True)
        return entry

    def write_results(self):
        path = self.args.results
        path.parent.mkdir(parents=True, exist_ok=True)
        with path.open("w") as handle:
            handle.write("# Outcome of the deliberate test bugs of mutants.tsv, one run each.\n")
            handle.write("\t".join(RESULT_COLUMNS) + "\n")
            for key in sorted(self.results, key=lambda name: int(name[1:])):
                entry = self.results[key]
                handle.write("\t".join(draw.escape(entry[c]) for c in RESULT_COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Run the planted faults of the mutant table.")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--results", type=Path, default=HERE / "results.tsv")
    parser.add_argument("--root", type=Path, default=ROOT, help="source tree")
    parser.add_argument("--build", type=Path, default=ROOT / "build",
                        help="build folder; copies go to BUILD/mutants/<id>")
    parser.add_argument("--units", default="", help="run only these units' rows")
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("--ci-units", default="",
                        help="units whose rows must be killed or waived for a zero exit")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=float, default=0,
                        help="wall-clock limit of one test in seconds (default from the baseline)")
    parser.add_argument("--timeout-factor", type=float, default=8.0)
    parser.add_argument("--min-timeout", type=float, default=600.0)
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--make-var", action="append", default=[],
                        help="NAME=VALUE passed to make, repeatable")
    parser.add_argument("--check", default=DEFAULT_CHECK,
                        help="elaboration check run before the test ({flist}); empty to skip")
    parser.add_argument("--build-error-pattern", default="",
                        help="regular expression that marks a build error in a test log")
    parser.add_argument("--proof-timeout", type=float, default=1800.0,
                        help="wall-clock limit of one equivalence proof in seconds")
    parser.add_argument("--keep", action="store_true", help="keep compiled models")
    args = parser.parse_args()
    args.ci_units = set(args.ci_units.split())

    rows = draw.read_table(args.table)
    if not rows:
        sys.exit(f"run: no rows in {args.table}")
    waived = [row["id"] for row in rows if is_waiver(row)]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"run: {len(waived)} waived rows ({' '.join(waived)}), at most {MAX_WAIVERS}")
    units = set(args.units.split())
    ids = set(args.ids.replace(",", " ").split())
    selected = [row for row in rows
                if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not selected:
        sys.exit("run: the selection holds no row")

    flists = dict(draw.read_units(args.root.resolve()))
    missing = sorted({row["unit"] for row in selected if row["unit"] not in flists})
    if missing:
        sys.exit(f"run: no unit test named {' '.join(missing)}")

    campaign = Campaign(args, selected, flists)
    needed = sorted({row["unit"] for row in selected})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(campaign.run_baseline, needed))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(campaign.run_row, selected))

    # SUMMARY
    entries = [campaign.results[row["id"]] for row in selected]
    counts = {"killed": 0, "proved": 0, "waived": 0, "survived": 0}
    for entry in entries:
        counts[entry["status"]] = counts.get(entry["status"], 0) + 1
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in counts.items())
          + f" of {len(entries)} rows, {len(waived)} of {MAX_WAIVERS} waivers used")

    failing = [entry for entry in entries
               if entry["ci"] == "yes" and entry["status"] not in ("killed", "proved", "waived")]
    broken = [unit for unit in needed
              if unit in args.ci_units and not campaign.baseline[unit]["passed"]]
    for entry in failing:
        action = {"survived": "needs a new test, a proof of equivalence or a waiver",
                  "line gone": "leaves the table",
                  "build error": "leaves the table"}.get(entry["status"], "was not killed")
        print(f"mutants: {entry['id']} ({entry['unit']}) {entry['status']}, {action}")
    for unit in broken:
        print(f"mutants: test-{unit} fails without any fault")
    return 1 if failing or broken else 0


if __name__ == "__main__":
    sys.exit(main())
