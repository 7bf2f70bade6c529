#!/usr/bin/env python3
import argparse
import os
import signal
import subprocess
import sys
import time

PAGE_KB = os.sysconf("SC_PAGE_SIZE") // 1024
EXIT_STOPPED = 3


def group_rss_kb(group):
    total = 0
    for name in os.listdir("/proc"):
        if not name.isdigit():
            continue
        try:
            with open(f"/proc/{name}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        # Fields after the name start at the state, so the group id is the third
        # and the resident pages the twenty-second.
        if int(fields[2]) == group:
            total += int(fields[21]) * PAGE_KB
    return total


def available_kb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1])
    raise RuntimeError("no MemAvailable in /proc/meminfo")


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGTERM)
    except ProcessLookupError:
        return
    try:
        process.wait(timeout=20)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--limit-gb", type=float, required=True, help="largest resident memory of the command")
    parser.add_argument("--floor-gb", type=float, required=True, help="least memory left free on the machine")
    parser.add_argument("--time-limit-min", type=float, default=0.0, help="longest wall time, 0 for none")
    parser.add_argument("--record", required=True, help="file for the peak, the wall time and the end")
    parser.add_argument("--interval", type=float, default=2.0)
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    if args.command and args.command[0] == "--":
        args.command = args.command[1:]
    if not args.command:
        sys.exit("mem_guard: no command")

    limit_kb = int(args.limit_gb * 1024 * 1024)
    floor_kb = int(args.floor_gb * 1024 * 1024)
    started = time.monotonic()
    process = subprocess.Popen(args.command, start_new_session=True)
    peak_kb = 0
    least_free_kb = available_kb()
    reason = ""

    while process.poll() is None:
        rss_kb = group_rss_kb(process.pid)
        free_kb = available_kb()
        peak_kb = max(peak_kb, rss_kb)
        least_free_kb = min(least_free_kb, free_kb)
        elapsed = time.monotonic() - started
        if rss_kb > limit_kb:
            reason = f"resident memory {rss_kb / 1048576:.1f} GB passed the limit of {args.limit_gb} GB"
        elif free_kb < floor_kb:
            reason = f"free memory {free_kb / 1048576:.1f} GB fell below {args.floor_gb} GB"
        elif args.time_limit_min > 0 and elapsed > args.time_limit_min * 60:
            reason = f"time-out after {args.time_limit_min:g} min"
        if reason:
            stop(process)
            break
        time.sleep(args.interval)

    seconds = time.monotonic() - started
    status = EXIT_STOPPED if reason else process.returncode
    if status < 0:
        status = 128 - status
    end = f"stopped, {reason}" if reason else ("finished" if status == 0 else f"failed, exit {status}")
    with open(args.record, "w") as handle:
        handle.write(f"end {end}\n")
        handle.write(f"peak_gb {peak_kb / 1048576:.2f}\n")
        handle.write(f"least_free_gb {least_free_kb / 1048576:.2f}\n")
        handle.write(f"wall_seconds {seconds:.0f}\n")
    print(f"mem_guard: {end}, peak {peak_kb / 1048576:.2f} GB, least free {least_free_kb / 1048576:.2f} GB, "
          f"{seconds:.0f} s", file=sys.stderr)
    sys.exit(status)


if __name__ == "__main__":
    main()
