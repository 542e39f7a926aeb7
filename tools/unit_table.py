#!/usr/bin/env python3
# ============================================================================
# unit_table.py : per-unit cells, registers and area from a synthesis log
# ============================================================================

import re
import sys

REGISTER = re.compile(r"^(DFF|SDF|DHL|DLL)")
MACRO = re.compile(r"^fake")
SECTION = re.compile(r"^=== (.+) ===$")
CELL = re.compile(r"^\s*(\d+)\s+([\d.]+|-)\s+(\S+)$")
SUMMARY = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)$")
RESIDENT = re.compile(r"Maximum resident set size \(kbytes\): (\d+)")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from ")
INSTANCE = re.compile(r"(?:^|\.)(u_[a-z_0-9]+)/")


def base_name(module):
    # Kept modules built per parameter set come out as name__hash, name$1
    module = module.lstrip("\\")
    return re.split(r"__|\$", module)[0]


def parse(log_path):
    modules = {}
    summary = None
    current = None
    in_submodules = False
    with open(log_path) as log:
        for line in log:
            line = line.rstrip("\n")
            match = SUMMARY.search(line)
            if match:
                summary = match
            match = SECTION.match(line)
            if match:
                name = match.group(1)
                current = None if name == "design hierarchy" else name
                in_submodules = False
                if current is not None:
                    modules[current] = {"cells": 0, "area": 0.0, "registers": 0,
                                        "macros": 0, "children": {}}
                continue
            if current is None:
                continue
            match = CELL.match(line)
            if not match:
                continue
            count, area, kind = int(match.group(1)), match.group(2), match.group(3)
            record = modules[current]
            if kind == "submodules":
                in_submodules = True
            elif kind in ("ports", "port", "bits", "cells"):
                continue
            elif area == "-" and in_submodules:
                record["children"][kind] = record["children"].get(kind, 0) + count
            elif area != "-":
                record["cells"] += count
                record["area"] += float(area)
                if REGISTER.match(kind):
                    record["registers"] += count
                if MACRO.match(kind):
                    record["macros"] += count
    return modules, summary


def static_slack(log_path):
    # Endpoints of the static report before placement, by unit instance
    worst = {}
    with open(log_path) as log:
        for line in log:
            match = ENDPOINT.match(line)
            if not match:
                continue
            unit = INSTANCE.search(match.group(1))
            name = unit.group(1) if unit else "top level"
            slack = float(match.group(2))
            count, least = worst.get(name, (0, slack))
            worst[name] = (count + (slack < 0), min(least, slack))
    return worst


def instance_counts(modules):
    children = {child for record in modules.values() for child in record["children"]}
    tops = [name for name in modules if name not in children]
    if len(tops) != 1:
        raise SystemExit(f"unit_table: expected one top module, found {tops}")
    counts = {name: 0 for name in modules}

    def walk(name, times):
        counts[name] += times
        for child, number in modules[name]["children"].items():
            if child not in modules:
                raise SystemExit(f"unit_table: no section for module {child}")
            walk(child, times * number)

    walk(tops[0], 1)
    return tops[0], counts


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: unit_table.py SYNTH_LOG TIME_FILE")
    modules, summary = parse(sys.argv[1])
    if not modules or summary is None:
        raise SystemExit(f"unit_table: no cell report or no estimate in {sys.argv[1]}")
    top, counts = instance_counts(modules)

    # Group variants of one module
    rows = {}
    for name, record in modules.items():
        unit = "top level" if name == top else base_name(name)
        row = rows.setdefault(unit, {"instances": 0, "cells": 0, "registers": 0,
                                     "macros": 0, "area": 0.0})
        times = counts[name]
        row["instances"] += times
        for field in ("cells", "registers", "macros", "area"):
            row[field] += record[field] * times

    resident = None
    with open(sys.argv[2]) as timing:
        for line in timing:
            match = RESIDENT.search(line)
            if match:
                resident = int(match.group(1))
    if resident is None:
        raise SystemExit(f"unit_table: no peak memory in {sys.argv[2]}")

    cells, registers, area = int(summary.group(1)), int(summary.group(2)), float(summary.group(3))
    print(f"Whole design: {cells} cells, {registers} registers, area {area:.0f} um2")
    print(f"Layout estimate: {summary.group(4)}")
    print(f"Peak memory: {resident / 1048576:.1f} GiB")
    print()
    header = f"{'Unit':<20} {'Inst':>4} {'Cells':>10} {'Registers':>10} {'Macros':>6} {'Area um2':>10} {'Share':>6}"
    print(header)
    print("-" * len(header))
    total = sum(row["area"] for row in rows.values())
    for unit, row in sorted(rows.items(), key=lambda item: -item[1]["area"]):
        print(f"{unit:<20} {row['instances']:>4} {row['cells']:>10} {row['registers']:>10} "
              f"{row['macros']:>6} {row['area']:>10.0f} {100 * row['area'] / total:>5.1f}%")
    print("-" * len(header))
    print(f"{'sum':<20} {'':>4} {sum(r['cells'] for r in rows.values()):>10} "
          f"{sum(r['registers'] for r in rows.values()):>10} "
          f"{sum(r['macros'] for r in rows.values()):>6} {total:>10.0f}")

    # Static report before placement: wires by fan-out, no buffers yet
    worst = static_slack(sys.argv[1])
    if not worst:
        raise SystemExit(f"unit_table: no endpoint report in {sys.argv[1]}")
    print()
    header = f"{'Instance':<20} {'Worst slack ps':>15} {'Failing endpoints':>18}"
    print(header)
    print("-" * len(header))
    for name, (count, least) in sorted(worst.items(), key=lambda item: item[1][1]):
        print(f"{name:<20} {least:>15.0f} {count:>18}")


if __name__ == "__main__":
    main()
