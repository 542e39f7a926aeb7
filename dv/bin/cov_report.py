#!/usr/bin/env python3
# ============================================================================
# cov_report.py : merge coverage runs and report RTL figures
# ============================================================================
#
# Usage: cov_report.py [--floor PERCENT] [--plan-covers FILE]
#                      COV_DIR KNOWN_ISSUES EXCLUSIONS TARGET...
# Every figure is computed by verilator_coverage. This script only checks
# that each run happened, selects the RTL points, applies the exclusions and
# fails below the floor or on a missed cover point of FILE.

import argparse
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys

SEP = "\x01"
KEY = "\x02"
KINDS = ("line", "branch")


def fields(record):
    """Split one point's quoted key into a dictionary."""
    key = record[record.index("'") + 1:record.rindex("'")]
    return dict(item.split(KEY, 1) for item in key.split(SEP) if KEY in item)


def read_points(path):
    with open(path, encoding="latin-1") as data:
        for text in data:
            if text.startswith("C '"):
                yield text, fields(text)


def read_exclusions(path):
    """Rows of file pattern, line range and reason; a row without a reason fails."""
    rows = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            if len(words) < 3:
                sys.exit(f"{path}:{number}: exclusion without a reason")
            pattern, lines, reason = words
            if lines == "*":
                low, high = 0, 1 << 30
            else:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
                if not match:
                    sys.exit(f"{path}:{number}: bad line range {lines}")
                low = int(match.group(1))
                high = int(match.group(2) or low)
            rows.append([pattern, low, high, reason, 0])
    return rows


def excluded(point, rows):
    for row in rows:
        if fnmatch.fnmatch(point["f"], row[0]) and row[1] <= int(point["l"]) <= row[2]:
            row[4] += 1
            return True
    return False


def summary(path):
    """Line and branch figures of one data file, as verilator_coverage gives them."""
    result = subprocess.run(["verilator_coverage", "--report", "summary", path],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"verilator_coverage failed on {path}: {result.stderr.strip()}")
    figures = {}
    for kind in KINDS:
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\)",
                          result.stdout, re.M)
        if not match:
            sys.exit(f"no {kind} figure for {path}:\n{result.stdout}")
        figures[kind] = (float(match.group(1)), int(match.group(2)), int(match.group(3)))
    return figures


def write_subset(path, points):
    with open(path, "w", encoding="latin-1") as data:
        data.write("# SystemC::Coverage-3\n")
        data.writelines(points)


def figure(value):
    percent, hit, total = value
    return f"{percent:5.1f}% {hit:5d}/{total:<5d}" if total else "    -            "


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--floor", type=float, default=0.0)
    parser.add_argument("--plan-covers")
    parser.add_argument("cov_dir")
    parser.add_argument("known_path")
    parser.add_argument("exclusion_path")
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()
    cov_dir, known_path, exclusion_path = args.cov_dir, args.known_path, args.exclusion_path
    targets = args.targets
    if not os.path.isfile(known_path):
        sys.exit(f"missing known-issues list {known_path}")
    with open(known_path) as known_file:
        known = known_file.read()
    rows = read_exclusions(exclusion_path)

    # ========================================================================
    # Run outcomes
    # ========================================================================

    passed = []
    failures = []
    expected_failures = []
    for target in targets:
        statuses = sorted(glob.glob(os.path.join(cov_dir, "runs", target, "*.status")))
        if not statuses:
            failures.append(f"{target}: no run recorded")
            continue
        for status_path in statuses:
            run = status_path[:-len(".status")]
            with open(status_path) as status_file:
                status = status_file.read().strip()
            name = f"{target}/{os.path.basename(run)}"
            if status == "PASS":
                passed.append(run + ".dat")
            elif f"``{target}``" in known:
                expected_failures.append(f"{name}: {status}")
            else:
                failures.append(f"{name}: {status}")

    if not passed:
        sys.exit("coverage: no run passed, nothing to measure")

    # ========================================================================
    # Merge with the hierarchy dropped
    # ========================================================================

    # Points are keyed by hierarchy and by parameter set as well, so the same
    # RTL line seen from two benches or two instances would count twice. The
    # hierarchy and the parameter suffix of the page are dropped from RTL
    # points before merging; cover points keep theirs.
    for stale_dir in ("normal", "subset", "annotate"):
        shutil.rmtree(os.path.join(cov_dir, stale_dir), ignore_errors=True)
    normal_dir = os.path.join(cov_dir, "normal")
    os.makedirs(normal_dir)
    normal_files = []
    for index, path in enumerate(passed):
        kept = []
        for text, point in read_points(path):
            if point.get("t") == "user":
                kept.append(text)
            elif point.get("t") in KINDS:
                text = re.sub(SEP + "h" + KEY + "[^" + SEP + "']*", "", text)
                kept.append(re.sub("(" + SEP + "page" + KEY + "[^" + SEP + "']*?)__[^"
                                   + SEP + "']*", r"\1", text))
        normal = os.path.join(normal_dir, f"run{index}.dat")
        write_subset(normal, kept)
        normal_files.append(normal)

    merged = os.path.join(cov_dir, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + normal_files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        sys.exit(f"verilator_coverage merge failed: {result.stderr.strip()}")

    # ========================================================================
    # RTL points, exclusions applied
    # ========================================================================

    rtl = []
    user = []
    for text, point in read_points(merged):
        if point["t"] == "user":
            user.append((point, int(text.rsplit(None, 1)[1])))
        elif point["f"].startswith("rtl/") and not excluded(point, rows):
            rtl.append((text, point))

    # A row must still point into an existing RTL file; a row that matched no
    # point is only reported, because its unit may not have run
    for row in rows:
        sources = [name for name in glob.glob(row[0]) if os.path.isfile(name)]
        if not sources:
            sys.exit(f"exclusion {row[0]} names no file")
        for name in sources:
            with open(name) as source:
                if row[2] != 1 << 30 and row[2] > sum(1 for _ in source):
                    sys.exit(f"exclusion {row[0]} {row[1]}-{row[2]} runs past the end of {name}")

    rtl_path = os.path.join(cov_dir, "rtl.dat")
    write_subset(rtl_path, [text for text, _ in rtl])
    annotate_dir = os.path.join(cov_dir, "annotate")
    result = subprocess.run(["verilator_coverage", "--annotate-all", "--annotate-points",
                             "--annotate", annotate_dir, rtl_path],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"verilator_coverage annotate failed: {result.stderr.strip()}")

    # ========================================================================
    # Figures per unit and per file
    # ========================================================================

    subset_dir = os.path.join(cov_dir, "subset")
    os.makedirs(subset_dir)
    units = sorted({point["f"].split("/")[1] for _, point in rtl})
    files = sorted({point["f"] for _, point in rtl})

    def subset_figures(name, select):
        path = os.path.join(subset_dir, name.replace("/", "_") + ".dat")
        write_subset(path, [text for text, point in rtl if select(point["f"])])
        return summary(path)

    unit_figures = {unit: subset_figures(unit, lambda f, u=unit: f.split("/")[1] == u)
                    for unit in units}
    file_figures = {name: subset_figures(name, lambda f, n=name: f == n) for name in files}
    total = summary(rtl_path)

    report_lines = [f"{'unit':<12} {'line':<18} {'branch':<18}"]
    for unit in units:
        line_value, branch_value = (unit_figures[unit][kind] for kind in KINDS)
        report_lines.append(f"{unit:<12} {figure(line_value)} {figure(branch_value)}")
    report_lines.append(f"{'total':<12} {figure(total['line'])} {figure(total['branch'])}")

    ranked = sorted(files, key=lambda name: min(file_figures[name][kind][0]
                                                for kind in KINDS
                                                if file_figures[name][kind][2]))
    file_lines = [f"{'file':<40} {'line':<18} {'branch':<18}"]
    for name in ranked:
        file_lines.append(f"{name:<40} {figure(file_figures[name]['line'])} "
                          f"{figure(file_figures[name]['branch'])}")

    user_lines = []
    for point, count in sorted(user, key=lambda item: item[0].get("h", "")):
        name = point.get("h", "")
        if not name.endswith(point.get("o", "")):
            name += "." + point["o"]
        for code, text in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
            name = name.replace(code, text)
        user_lines.append(f"{count:10d}  {name}")
    user_hit = sum(1 for _, count in user if count > 0)

    exclusion_lines = [f"{row[4]:5d} points  {row[0]} {row[1]}-{row[2]}  {row[3]}"
                       for row in rows]

    # ========================================================================
    # Floor and plan cover points
    # ========================================================================

    shortfalls = [f"{kind} coverage {total[kind][0]:.1f}% below the floor of {args.floor:g}%"
                  for kind in KINDS if total[kind][0] < args.floor]
    if args.plan_covers:
        planned = [point for point, _ in user if point.get("f") == args.plan_covers]
        if not planned:
            shortfalls.append(f"no cover point of {args.plan_covers} in the data")
        shortfalls += [f"cover point {point.get('o', '?')} of {args.plan_covers} not hit"
                       for point, count in user
                       if point.get("f") == args.plan_covers and count == 0]

    # ========================================================================
    # Report
    # ========================================================================

    sections = [
        ("RTL line and branch coverage", report_lines),
        ("Files, lowest first", file_lines),
        (f"Cover points, {user_hit} of {len(user)} hit", user_lines or ["none"]),
        ("Exclusions", exclusion_lines or ["none"]),
        (f"Floor {args.floor:g}% and plan cover points", shortfalls or ["met"]),
        (f"Runs: {len(passed)} passed, {len(expected_failures)} known failures, "
         f"{len(failures)} failed", expected_failures + failures or ["all passed"]),
    ]
    text = []
    for title, body in sections:
        text += [title, "-" * len(title)] + body + [""]
    with open(os.path.join(cov_dir, "report.txt"), "w") as report:
        report.write("\n".join(text) + "\n")

    print("\n".join(report_lines))
    print(f"cover points: {user_hit} of {len(user)} hit")
    for name in expected_failures:
        print(f"XFAIL  {name}")
    for name in failures:
        print(f"FAIL   {name}")
    print(f"report: {os.path.join(cov_dir, 'report.txt')}, annotated sources: {annotate_dir}")
    for text in shortfalls:
        print(f"SHORT  {text}")
    if failures:
        sys.exit(f"coverage: {len(failures)} runs failed or did not run")
    if shortfalls:
        sys.exit(f"coverage: {len(shortfalls)} shortfalls")


if __name__ == "__main__":
    main()
