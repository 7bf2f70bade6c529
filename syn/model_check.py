#!/usr/bin/env python3
import argparse
import re
import sys

# Largest differences taken as agreement, in ps. Setup times are the same
# figure read two ways. Output delays differ by the slew that each writer
# assumes at the smallest load. The check gives an input-to-output arc the
# worst delay of its input or its output, so there it is only a bound.
SETUP_TOLERANCE = 1.0
DELAY_TOLERANCE = 10.0

PIN = re.compile(r'pin\("([^"]+)"\)\s*\{\s*direction\s*:\s*(\w+);(.*?)(?=\n\s*pin\(|\n\s*bus\(|\n\s*\}\s*\n\s*\}\s*$|\Z)',
                 re.S)
TIMING = re.compile(r"timing\(\)\s*\{(.*?)\n\s*\}\s*(?=timing\(\)|\Z)", re.S)
RELATED = re.compile(r'related_pin\s*:\s*"([^"]+)"')
KIND = re.compile(r"timing_type\s*:\s*(\w+)")
TABLE = re.compile(r'(rise_constraint|fall_constraint|cell_rise|cell_fall)\s*\([^)]*\)\s*\{.*?values\("([^"]+)"\)', re.S)


def read_arcs(path):
    text = open(path).read()
    arcs = {}
    pins = {}
    for name, direction, body in PIN.findall(text):
        pins[name] = direction
        for timing in TIMING.findall(body + "\n"):
            related = RELATED.search(timing)
            kind = KIND.search(timing)
            if not related or not kind or kind.group(1) not in ("setup_rising", "rising_edge", "combinational"):
                continue
            values = [[float(value) for value in match[1].split(",")] for match in TABLE.findall(timing)]
            if not values:
                sys.exit(f"model_check: {path}: arc of {name} without values")
            # The worst of rise and fall at the smallest load.
            arcs[(name, kind.group(1), related.group(1))] = max(table[0] for table in values)
    if not pins:
        sys.exit(f"model_check: {path}: no pins read")
    return pins, arcs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("check")
    args = parser.parse_args()

    model_pins, model = read_arcs(args.model)
    check_pins, check = read_arcs(args.check)
    faults = []

    if model_pins != check_pins:
        faults.append(f"pins differ: {len(model_pins)} in the model, {len(check_pins)} in the check")
    for key in sorted(set(check) - set(model)):
        faults.append(f"no arc in the model: {key[2]} to {key[0]} ({key[1]})")
    for key in sorted(set(model) - set(check)):
        faults.append(f"arc in the model only: {key[2]} to {key[0]} ({key[1]})")

    worst = {}
    for key in set(model) & set(check):
        difference = abs(model[key] - check[key])
        tolerance = SETUP_TOLERANCE if key[1] == "setup_rising" else DELAY_TOLERANCE
        if key[1] == "combinational":
            failed = model[key] > check[key] + tolerance
        else:
            failed = difference > tolerance
        if failed:
            faults.append(f"{key[2]} to {key[0]} ({key[1]}): {model[key]:.1f} ps in the model, "
                          f"{check[key]:.1f} ps in the check")
        if difference >= worst.get(key[1], (-1.0, None))[0]:
            worst[key[1]] = (difference, key)

    for kind in ("setup_rising", "rising_edge", "combinational"):
        count = sum(1 for key in model if key[1] == kind)
        if kind in worst:
            difference, key = worst[kind]
            print(f"{kind}: {count} arcs, largest difference {difference:.3f} ps at {key[0]}")
        else:
            print(f"{kind}: {count} arcs")
    for fault in faults[:40]:
        print(f"FAIL {fault}")
    if len(faults) > 40:
        print(f"FAIL and {len(faults) - 40} more")
    if not model:
        faults.append("the model holds no arcs")
    print(f"model check: {'fail' if faults else 'pass'}, {len(model_pins)} pins")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
