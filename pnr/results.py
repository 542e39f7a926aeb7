#!/usr/bin/env python3
# ============================================================================
# results.py : layout and equivalence table of the routed units
# ============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
COLUMNS = (
    ("unit", "Unit", "<"),
    ("commit", "RTL commit", "<"),
    ("cells", "Cells", ">"),
    ("macros", "Macros", ">"),
    ("routed_cells", "Routed cells", ">"),
    ("open", "Open nets", ">"),
    ("drc", "DRC", ">"),
    ("setup_WC", "WNS WC", ">"),
    ("hold_WC", "WHS WC", ">"),
    ("setup_BC", "WNS BC", ">"),
    ("hold_BC", "WHS BC", ">"),
    ("equivalence", "Equivalence", "<"),
    ("threads", "Threads", ">"),
    ("minutes", "Minutes", ">"),
    ("peak_gib", "Peak GiB", ">"),
)


def read_metrics(path):
    if not path.is_file():
        return None
    return json.loads(path.read_text())


def read_signoff(path):
    figures = {}
    if not path.is_file():
        return figures
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 3:
            continue
        check, corner, value = words
        figures[(check, corner)] = float(value)
    return figures


def read_time(path):
    if not path.is_file():
        return None, None
    text = path.read_text()
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    minutes = None
    if wall:
        seconds = 0.0
        for part in wall.group(1).split(":"):
            seconds = seconds * 60 + float(part)
        minutes = seconds / 60
    peak_gib = int(peak.group(1)) / 2**20 if peak else None
    return minutes, peak_gib


def read_source(path):
    """Commit of the RTL and thread count that the synthesis stage recorded."""
    source = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 2:
                source[words[0]] = words[1]
    threads = source.get("threads")
    return source.get("commit"), int(threads) if threads else None


def unit_row(pnr_dir, unit):
    """Figures of one unit and the list of its failures."""
    row = {"unit": unit}
    failures = []
    row["commit"], row["threads"] = read_source(pnr_dir / unit / "source.txt")
    flow = pnr_dir / unit / "flow"
    logs = flow / "logs" / "asap7" / unit / "base"
    reports = flow / "reports" / "asap7" / unit / "base"

    # Netlist size
    floorplan = read_metrics(logs / "2_1_floorplan.json")
    if floorplan is None:
        return row, ["no floorplan, so no layout figure"]
    row["cells"] = floorplan["floorplan__design__instance__count"]
    row["macros"] = floorplan["floorplan__design__instance__count__macros"]

    # Routing
    route = read_metrics(logs / "5_2_route.json")
    if route is None or "detailedroute__route__drc_errors" not in route:
        return row, ["detailed routing did not finish, so no timing or equivalence figure"]
    row["drc"] = route["detailedroute__route__drc_errors"]
    if row["drc"] != 0:
        failures.append(f"{row['drc']} router DRC violations")

    # A final report that stopped early leaves its metrics file without counts
    final = read_metrics(logs / "6_report.json") or {}
    stdcells = final.get("finish__design__instance__count__stdcell")
    macros = final.get("finish__design__instance__count__macros")
    if stdcells is None or macros is None:
        failures.append("no final report")
    else:
        row["routed_cells"] = stdcells + macros

    # Timing per corner and open nets
    signoff = read_signoff(reports / "signoff.txt")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            value = signoff.get((check, corner))
            if value is None:
                failures.append(f"no {check} slack at {corner}")
                continue
            row[f"{check}_{corner}"] = value
            if value < 0:
                failures.append(f"{check} slack {value:.1f} ps at {corner}")
    open_nets = signoff.get(("open", "all"))
    if open_nets is None:
        failures.append("no open net count")
    else:
        row["open"] = int(open_nets)
        if open_nets:
            failures.append(f"{int(open_nets)} nets not routed")

    # Equivalence of the routed netlist
    status_file = pnr_dir / unit / "eq" / "status.txt"
    if not status_file.is_file():
        row["equivalence"] = "not run"
        failures.append("equivalence not run")
    else:
        words = status_file.read_text().split()
        code = int(words[1])
        row["equivalence"] = "pass" if code == 0 else f"fail, exit {code}"
        if code != 0:
            failures.append(f"equivalence exit {code}")

    minutes, peak_gib = read_time(flow / "time.txt")
    row["minutes"] = minutes
    row["peak_gib"] = peak_gib
    return row, failures


def cell_text(value):
    if value is None:
        return "-"
    if isinstance(value, float):
        return f"{value:.1f}"
    if isinstance(value, int):
        return f"{value:,}"
    return str(value)


def main():
    pnr_dir = Path(sys.argv[1])
    units = sys.argv[2:]
    rows = []
    problems = []
    for unit in units:
        row, failures = unit_row(pnr_dir, unit)
        rows.append(row)
        problems.extend(f"{unit}: {failure}" for failure in failures)

    # Table, slacks in ps
    table = [[title for _, title, _ in COLUMNS]]
    for row in rows:
        table.append([cell_text(row.get(key)) for key, _, _ in COLUMNS])
    widths = [max(len(line[i]) for line in table) for i in range(len(COLUMNS))]
    lines = []
    for line in table:
        cells = []
        for (_, _, align), width, text in zip(COLUMNS, widths, line):
            cells.append(text.ljust(width) if align == "<" else text.rjust(width))
        lines.append("  ".join(cells))
    lines.extend(problems if problems else ["every unit routed, timed and proved equal"])
    text = "\n".join(lines) + "\n"
    (pnr_dir / "results.txt").write_text(text)
    sys.stdout.write(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
