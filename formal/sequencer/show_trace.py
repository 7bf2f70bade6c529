#!/usr/bin/env python3
import argparse
import sys


def read_vcd(path):
    names = {}  # id code -> list of full names
    widths = {}
    scope = []
    changes = []  # (time, id, value)
    time = 0
    with open(path) as vcd:
        tokens = iter(vcd.read().split())
    for token in tokens:
        if token == "$scope":
            next(tokens)
            scope.append(next(tokens))
            next(tokens)
        elif token == "$upscope":
            scope.pop()
            next(tokens)
        elif token == "$var":
            next(tokens)
            width = int(next(tokens))
            code = next(tokens)
            name = next(tokens)
            while next(tokens) != "$end":
                pass
            names.setdefault(code, []).append(".".join(scope + [name]))
            widths[code] = width
        elif token.startswith("$"):
            if token not in ("$dumpvars", "$end"):
                while next(tokens) != "$end":
                    pass
        elif token.startswith("#"):
            time = int(token[1:])
        elif token[0] in "bBrR":
            changes.append((time, next(tokens), token[1:]))
        elif token[0] in "01xzXZ":
            changes.append((time, token[1:], token[0]))
    return names, widths, changes


def main():
    parser = argparse.ArgumentParser(description="Print chosen signals of a proof trace, one line per clock step.")
    parser.add_argument("vcd")
    parser.add_argument("signals", nargs="+",
                        help="name endings, for example dut.m_po_valid; NAME/W splits the value into "
                        "fields of W bits, lowest first")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--hex", action="store_true")
    args = parser.parse_args()

    names, widths, changes = read_vcd(args.vcd)
    fields = {}
    for number, wanted in enumerate(args.signals):
        if "/" in wanted:
            name, width = wanted.split("/")
            args.signals[number] = name
            fields[name] = int(width)
    chosen = {}
    for code, full in names.items():
        for name in full:
            for wanted in args.signals:
                if name == wanted or name.endswith("." + wanted):
                    chosen.setdefault(wanted, code)
    clock = None
    for code, full in names.items():
        if any(name.split(".")[-1] == args.clock for name in full):
            clock = code
            break
    missing = [wanted for wanted in args.signals if wanted not in chosen]
    if missing or clock is None:
        sys.exit("not in the trace: " + " ".join(missing or [args.clock]))

    # A step's values are the ones set in the time slot where the clock rises.
    values = {}
    rows = []
    slots = {}
    order = []
    for time, code, value in changes:
        if time not in slots:
            slots[time] = []
            order.append(time)
        slots[time].append((code, value))
    clock_value = "0"
    for time in order:
        before = clock_value
        for code, value in slots[time]:
            values[code] = value
        clock_value = values.get(clock, "0")
        if clock_value == "1" and (before == "0" or time == order[0]):
            row = []
            for wanted in args.signals:
                raw = values.get(chosen[wanted], "x")
                if "x" in raw.lower() or "z" in raw.lower():
                    row.append(raw)
                elif wanted in fields:
                    value = int(raw, 2)
                    width = fields[wanted]
                    count = max(1, widths[chosen[wanted]] // width)
                    parts = [(value >> (width * part)) & ((1 << width) - 1) for part in range(count)]
                    row.append(",".join(format(part, "x" if args.hex else "d") for part in parts))
                elif args.hex:
                    row.append(format(int(raw, 2), "x"))
                else:
                    row.append(str(int(raw, 2)))
            rows.append(row)
    print("step " + " ".join(name.split(".")[-1] for name in args.signals))
    for number, row in enumerate(rows):
        print(f"{number:4d} " + " ".join(row))

if __name__ == "__main__":
    main()
