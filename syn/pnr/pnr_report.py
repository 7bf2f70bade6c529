#!/usr/bin/env python3
"""Reads the reports of layout runs, prints their figures and fails on a miss."""

import argparse
import math
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SLACK_LINE = re.compile(r"slack (WC|BC) (setup|hold) worst (-?[0-9.]+) total (-?[0-9.]+)$")
FIGURE_LINE = re.compile(r"(unrouted|cells) ([0-9]+)$|(area|core|utilization) ([0-9.]+)$")
ROUTER_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.")
DRC_DETAIL = ("srcs:", "bbox", "congestion information", "comment:")
# The timer reports a slack of about 1e42 where no path is constrained.
NO_PATH_PS = 1e6


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text().splitlines()


def signoff(path):
    figures = {}
    for line in read(path):
        line = line.strip()
        slack = SLACK_LINE.match(line)
        figure = FIGURE_LINE.match(line)
        if slack:
            corner, check, worst, total = slack.groups()
            key = f"{corner}_{check}"
            if key in figures:
                raise ReportError(f"{path}: second {corner} {check} line")
            if abs(float(worst)) >= NO_PATH_PS:
                raise ReportError(f"{path}: no path is timed for {corner} {check}")
            value = float(worst)
            # A slack printed as -0.00 was negative before rounding.
            if value == 0 and worst.startswith("-"):
                value = -0.0
            figures[key] = (value, float(total))
        elif figure:
            name = figure.group(1) or figure.group(3)
            figures[name] = float(figure.group(2) or figure.group(4))
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    needed = [f"{c}_{k}" for c in CORNERS for k in ("setup", "hold")]
    needed += ["unrouted", "cells", "area", "core", "utilization"]
    for name in needed:
        if name not in figures:
            raise ReportError(f"{path} has no {name} line")
    return figures


def drc_count(report, log):
    count = 0
    for line in read(report):
        text = line.strip()
        if text.startswith("violation type:"):
            count += 1
        elif text and not text.startswith(DRC_DETAIL):
            raise ReportError(f"{report}: cannot parse '{text}'")
    counts = [int(m.group(1)) for m in map(ROUTER_COUNT.search, read(log)) if m]
    if not counts:
        raise ReportError(f"{log} has no violation count of the router")
    if counts[-1] != count:
        raise ReportError(f"{report} lists {count} violations, the router's last count is {counts[-1]}")
    return count


def equivalence(path):
    if not path.is_file():
        return "not run"
    match = re.fullmatch(r"equivalence \S+ exit ([0-9]+)", path.read_text().strip())
    if not match:
        raise ReportError(f"{path}: cannot parse its line")
    return "proved" if match.group(1) == "0" else f"failed (exit {match.group(1)})"


def unit_figures(pnr_dir, unit):
    base = pnr_dir / unit
    reports = base / "reports/asap7" / unit / "base"
    logs = base / "logs/asap7" / unit / "base"
    figures = signoff(reports / "6_signoff.rpt")
    figures["drc"] = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    figures["equivalence"] = equivalence(base / "equiv/status.txt")
    return figures


def misses(figures):
    found = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            worst = figures[f"{corner}_{check}"][0]
            if worst < 0 or math.copysign(1.0, worst) < 0:
                found.append(f"{check} slack {worst:.1f} ps at {corner}")
    for name in ("drc", "unrouted"):
        if figures[name] > 0:
            found.append(f"{figures[name]:.0f} {name}")
    return found


def table(rows):
    head = ["unit", "cells", "area (um2)", "utilization (%)", "setup slack / TNS, slow (ps)",
            "setup slack / TNS, fast (ps)", "hold slack, slow / fast (ps)", "DRC", "unrouted", "equivalence",
            "make target"]
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [head] + rows:
        lines.append(f"   * - {row[0]}")
        lines += [f"     - {cell}" for cell in row[1:]]
    return "\n".join(lines)


def table_row(unit, f):
    return [f"``{unit}``", f"{f['cells']:,.0f}", f"{f['area']:,.0f}", f"{f['utilization']:.1f}",
            f"{f['WC_setup'][0]:.1f} / {f['WC_setup'][1]:.1f}", f"{f['BC_setup'][0]:.1f} / {f['BC_setup'][1]:.1f}",
            f"{f['WC_hold'][0]:.1f} / {f['BC_hold'][0]:.1f}", f"{f['drc']:.0f}", f"{f['unrouted']:.0f}",
            f["equivalence"], f"``make pnr-unit-{unit}``, ``make equiv-unit-{unit}``"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", action="store_true", help="print an RST table of every unit")
    parser.add_argument("pnr_dir", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = False
    rows = []
    for unit in args.units:
        try:
            figures = unit_figures(args.pnr_dir, unit)
        except ReportError as error:
            print(f"{unit}: {error}", file=sys.stderr)
            failed = True
            continue
        rows.append(table_row(unit, figures))
        for miss in misses(figures):
            print(f"{unit}: {miss}", file=sys.stderr)
            failed = True
        if args.table and figures["equivalence"] != "proved":
            print(f"{unit}: equivalence {figures['equivalence']}", file=sys.stderr)
            failed = True
        if not args.table:
            slacks = ", ".join(f"{corner} setup {figures[corner + '_setup'][0]:.1f} ps "
                               f"(TNS {figures[corner + '_setup'][1]:.1f}), hold {figures[corner + '_hold'][0]:.1f} ps"
                               for corner in CORNERS)
            print(f"{unit}: {figures['cells']:.0f} cells, {figures['area']:.1f} um2, "
                  f"{figures['utilization']:.1f} % used, {slacks}, {figures['drc']} DRC, "
                  f"{figures['unrouted']:.0f} unrouted")
    if args.table:
        print(table(rows))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
