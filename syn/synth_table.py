#!/usr/bin/env python3
import pathlib
import sys

PERIOD_PS = 2600.0

COLUMNS = [
    ("unit", "unit"),
    ("cells", "cells"),
    ("registers", "registers"),
    ("macros", "macros"),
    ("area", "area (um2)"),
    ("slack", "slack, layout estimate (ps)"),
    ("sta_slack", "slack, ideal clock (ps)"),
    ("internal_slack", "register paths, ideal clock (ps)"),
    ("seconds", "run time (s)"),
]


def read_summary(path):
    fields = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        fields[key] = value.strip()

    # A run with black boxes is listed by the figures of the whole build.
    if "build_slack" in fields:
        for key in ("cells", "registers", "area", "slack", "sta_slack", "internal_slack"):
            fields[key] = fields[f"build_{key}"]
        for key in ("startpoint", "endpoint"):
            fields[key] = f"{fields['build_run']}: {fields[f'build_{key}']}"
        fields["depth"] = "-"
        fields["path_cells"] = "see the summary of that run"
    return fields


def format_number(text):
    try:
        return f"{float(text):,.0f}"
    except ValueError:
        return text


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/syn")
    units = sys.argv[2:]
    if units:
        paths = [build / unit / "summary.txt" for unit in units]
        paths = [path for path in paths if path.exists()]
    else:
        paths = sorted(build.glob("*/summary.txt"))
    rows = [read_summary(path) for path in paths]
    if not rows:
        sys.exit(f"no summaries under {build}")

    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for index, (_, title) in enumerate(COLUMNS):
        print(f"   {'* -' if index == 0 else '  -'} {title}")
    for row in rows:
        for index, (key, _) in enumerate(COLUMNS):
            value = row.get(key, "-") or "-"
            if key in ("cells", "registers", "area"):
                value = format_number(value)
            if key == "unit":
                value = f"``{value}``"
            print(f"   {'* -' if index == 0 else '  -'} {value}")

    failing = [row for row in rows if row.get("slack", "-") not in ("-", "") and float(row["slack"]) < 0]
    if failing:
        print()
        print("Units that miss the clock of %.0f ps:" % PERIOD_PS)
        print()
        for row in failing:
            print(f"- ``{row['unit']}``: {row['slack']} ps from ``{row['startpoint']}`` to "
                  f"``{row['endpoint']}`` through {row['depth']} cells ({row['path_cells']})")


if __name__ == "__main__":
    main()
