#!/usr/bin/env python3
import argparse
import os
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

BUILD_PARAMS = {
    "large": [],
    "small": ["DATA_W=64", "NUM_FEEDS=8", "NUM_BANKS=4", "NUM_BUCKETS=512", "NUM_DOMAINS=16",
              "NUM_TEMPLATES=16"],
}

LINE_RATE = ["+no_drop=1", "+pl_stall=0", "+jop_stall=0", "+adm_stall=0", "+adm_lat=1", "+start_stall=0"]
HEAVY = ["+pl_stall=60", "+jop_stall=70", "+adm_stall=50", "+adm_lat=30", "+start_stall=60"]

# name, scenario, frames, plusargs
CASES = [
    ("directed", "directed", 0, []),
    ("random", "random", 400, []),
    ("random-stalls", "random", 400, HEAVY),
    ("rate64", "rate64", 400, LINE_RATE),
    ("rate92", "rate92", 200, LINE_RATE),
    ("rate9", "rate9", 40, LINE_RATE),
    ("rate1442", "rate1442", 60, LINE_RATE),
    ("rate1442-stalls", "rate1442", 30, HEAVY),
    ("jop-stall", "rate1442", 10, ["+jop_stall=95", "+pl_stall=0", "+adm_stall=0"]),
    ("reset", "random", 100, ["+reset_beats=150"]),
]


def run(cmd, log):
    with open(log, "w") as out:
        result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    with open(log) as text:
        lines = text.read().splitlines()
    passed = result.returncode == 0 and "PASS" in lines and not any(l.startswith("FAIL") for l in lines)
    return passed, lines


def main():
    parser = argparse.ArgumentParser(
        description="Generate the ingress vectors and run the port and timebase testbenches. --sim is a "
        "command that compiles and runs a file list in one step; the file list, parameter overrides "
        "and plusargs are appended to it.")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "ingress"))
    parser.add_argument("--sim", help="compile-and-run command for a file list, without the list")
    parser.add_argument("--verilator", action="store_true", help="build and run with Verilator")
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if not args.sim and not args.verilator:
        parser.error("give --sim or --verilator")

    os.makedirs(args.out, exist_ok=True)
    results = []

    def simulate(name, filelist, top, params, plusargs, build):
        log = os.path.join(args.out, name + ".log")
        if args.verilator:
            stem = os.path.splitext(os.path.basename(filelist))[0]
            obj = os.path.join(args.out, "obj_" + stem + "_" + build)
            binary = os.path.join(obj, "sim")
            if not os.path.exists(binary):
                cmd = ["verilator", "--binary", "--timing", "--assert", "-Irtl", "-f", filelist,
                       "--top-module", top, "-Mdir", obj, "-o", "sim", "-j", str(os.cpu_count() or 2)]
                cmd += ["-G" + p for p in params]
                ok, lines = run(cmd, log + ".build")
                if not os.path.exists(binary):
                    print("\n".join(lines[-20:]))
                    results.append((name, False))
                    return
            cmd = [binary, f"+seed={args.seed}"] + plusargs
        else:
            cmd = shlex.split(args.sim) + ["-f", filelist] + ["-G" + p for p in params]
            cmd += [f"+seed={args.seed}"] + plusargs
        ok, lines = run(cmd, log)
        detail = [l for l in lines if "latency" in l or l.startswith("ERROR")][:3]
        print(f"{'PASS' if ok else 'FAIL'} {name}" + "".join("\n    " + d for d in detail))
        results.append((name, ok))

    for build in args.builds.split(","):
        for name, scenario, frames, plusargs in CASES:
            vec = os.path.join(args.out, f"vec_{build}_{name}")
            gen = [sys.executable, os.path.join(HERE, "gen_ingress.py"), "--out", vec, "--build", build,
                   "--scenario", scenario, "--seed", str(args.seed)]
            if frames:
                gen += ["--frames", str(frames)]
            subprocess.run(gen, cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
            extra = []
            if any(p.startswith("+reset_beats") for p in plusargs):
                # after the reset the directed set runs from the first cycle
                vec2 = vec + "_after"
                subprocess.run([sys.executable, os.path.join(HERE, "gen_ingress.py"), "--out", vec2, "--build",
                                build, "--scenario", "directed", "--seed", str(args.seed + 100)],
                               cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
                extra = [f"+dir2={vec2}"]
            simulate(f"{build}-{name}", "dv/ingress/ingress.f", "tb", BUILD_PARAMS[build],
                     [f"+dir={vec}"] + plusargs + extra, build)
    simulate("timebase", "dv/ingress/timebase.f", "tb", [], [], "large")

    failed = sum(1 for _, ok in results if not ok)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
