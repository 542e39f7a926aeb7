#!/usr/bin/env python3
# ============================================================================
# mutate.py : draw, apply and run one-line RTL mutants
# ============================================================================
"""Deliberate test bugs.

draw:  pick lines of a unit's RTL with shuf (half control, half data) and a
       fault for each from the fixed operator list; append rows to the table.
       With --since, only lines added or changed since that commit are drawn.
run:   apply each row of the table to a copy of the repository and run the
       row's test there; a failing test kills the mutant, once the same test
       has passed on an unchanged copy.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "kind", "operator", "file", "line", "old", "new", "test", "disposition"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("not-dropped", r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|credit|count|pending|busy|idle|grant|stall|last)\b")
SKIP = re.compile(r"^\s*(//|$|module\b|endmodule|import\b|parameter\b|localparam\b|input\b|output\b|"
                  r"logic\b|typedef\b|end\b|begin\b|else\b|`|\)|\(|assert\b|bind\b)")


def unit_files(unit_list):
    if unit_list.endswith(".sv"):
        return unit_list.split(",")
    if "," in unit_list:
        return [path for item in unit_list.split(",") for path in unit_files(item)]
    files = []
    with open(unit_list) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line.endswith(".sv"):
                files.append(line)
    return files


def changed_lines(files, since):
    """Lines of the working tree that differ from commit since, by file."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", "--no-ext-diff", "--src-prefix=a/",
                             "--dst-prefix=b/", since, "--"] + files,
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"mutants: git diff against {since} failed: {result.stderr.strip()}")
    changed = set()
    path = None
    for text in result.stdout.split("\n"):
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
            continue
        match = re.match(r"@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@", text)
        if match and path:
            start = int(match.group(1))
            count = int(match.group(2)) if match.group(2) is not None else 1
            changed.update((path, number) for number in range(start, start + count))
    return changed


def candidates(files, allowed=None):
    control, data = [], []
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if allowed is not None and (path, number) not in allowed:
                    continue
                if SKIP.match(text) or "$" in text or "genvar" in text:
                    continue
                if not any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                    continue
                (control if CONTROL_WORDS.search(text) else data).append((path, number))
    return control, data


def shuf(items, count, seed):
    lines = "\n".join(f"{path}:{number}" for path, number in items)
    # shuf reads its random source from a file; a seeded stream keeps draws repeatable
    with tempfile.NamedTemporaryFile(delete=False) as handle:
        handle.write((str(seed) * 4096).encode())
        source = handle.name
    result = subprocess.run(["shuf", "-n", str(count), "--random-source", source],
                            input=lines, capture_output=True, text=True, check=True)
    os.unlink(source)
    picked = []
    for row in result.stdout.split():
        path, number = row.rsplit(":", 1)
        picked.append((path, int(number)))
    return picked


def fault(text):
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            new = text[:match.start()] + replacement + text[match.end():]
            return name, new
    return None, None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


HEADER = """\
# Deliberate test bugs: one-line RTL mutants, each applied to a copy of
# the repository and run against its test. Generated rows are drawn by
# dv/mutants/mutate.py. disposition is what the run must find: killed,
# a survivor's waiver or equivalence with its reason, or a line gone from
# the RTL, which leaves the row without a run. An equivalence is argued
# from the RTL unless its reason names a proof.
"""


def write_table(rows):
    # The rules at the head of the table are kept as they stand
    header = HEADER
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            kept = [line for line in handle if line.startswith("#")]
        header = "".join(kept) or HEADER
    with open(TABLE, "w") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = unit_files(args.file_list)
    allowed = changed_lines(files, args.since) if args.since else None
    control, data = candidates(files, allowed)
    control = [item for item in control if (item[0], str(item[1])) not in taken]
    data = [item for item in data if (item[0], str(item[1])) not in taken]
    half = args.count // 2
    if args.kind == "data":
        half = args.count
    elif args.kind == "control":
        half = 0
    picked = [(item, "control") for item in shuf(control, args.count - half, args.seed)]
    picked += [(item, "data") for item in shuf(data, half, args.seed + 1)]
    print(f"mutants: {len(control)} control and {len(data)} data lines to draw from, "
          f"{len(picked)} drawn")
    next_id = max([int(row["id"]) for row in rows] or [0]) + 1
    for (path, number), kind in picked:
        with open(path) as handle:
            text = handle.read().split("\n")[number - 1]
        name, new = fault(text)
        rows.append({"id": next_id, "unit": args.unit, "kind": kind, "file": path,
                     "line": number, "old": text.strip(), "new": new.strip(),
                     "test": args.test, "disposition": "killed", "operator": name})
        print(f"{next_id:>3} {args.unit:<12} {kind:<8} {name:<14} {path}:{number}")
        next_id += 1
    write_table(rows)


def apply(root, row):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line that moved is found by its text when the text is unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def outcome(root, row, timeout):
    if not apply(root, row):
        return "line gone"
    lint = subprocess.run(["slang", "--quiet", "--top", "bsk_attn_top", "-f", "rtl/bsk_small.f"],
                          cwd=root, capture_output=True, text=True)
    if lint.returncode != 0:
        return "does not build"
    try:
        result = subprocess.run(["make", "--no-print-directory", row["test"],
                                 "BUILD_DIR=build", "SEEDS=1"],
                                cwd=root, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout"
    log = result.stdout + result.stderr
    if result.returncode == 0:
        return "survived"
    built = not re.search(r"(?i)(syntax error|cannot find|unknown module|failed to compile)", log)
    checked = re.search(r"(?i)(assert|mismatch|watchdog|expected)", log)
    return "killed" if built or checked else "does not build"


def run_one(args, row):
    root = os.path.join(args.work, f"mutant{row['id']}")
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree(".", root, ignore=shutil.ignore_patterns("build", ".git", "top_*"))
    result = outcome(root, row, args.timeout)
    shutil.rmtree(root, ignore_errors=True)
    return result


def baseline(args, test):
    """Whether the test passes on an unchanged copy."""
    root = os.path.join(args.work, "baseline_" + test)
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree(".", root, ignore=shutil.ignore_patterns("build", ".git", "top_*"))
    try:
        result = subprocess.run(["make", "--no-print-directory", test, "BUILD_DIR=build", "SEEDS=1"],
                                cwd=root, capture_output=True, text=True, timeout=args.timeout)
        passed = result.returncode == 0
    except subprocess.TimeoutExpired:
        passed = False
    shutil.rmtree(root, ignore_errors=True)
    return passed


def run(args):
    units = set(args.unit.split())
    rows = [row for row in read_table() if not units or row["unit"] in units]
    os.makedirs(args.work, exist_ok=True)
    # Each mutant runs in its own copy, so the rows run side by side, one
    # simulator build and run at a time in each
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        tests = sorted({row["test"] for row in rows})
        passing = dict(zip(tests, pool.map(lambda test: baseline(args, test), tests)))

        # A test that fails without a mutant kills nothing
        for test in tests:
            if not passing[test]:
                print(f"mutants: {test} fails on the unchanged RTL")
        results = list(pool.map(lambda row: run_one(args, row) if passing[row["test"]]
                                else "test fails unchanged", rows))
    failures = 0
    with open(os.path.join(args.work, "results.txt"), "w") as report:
        for row, result in zip(rows, results):
            expected = row["disposition"].split(":")[0]
            accepted = result == "killed" or (result == "survived"
                                              and expected in ("waived", "equivalent"))
            if result == "does not build" and expected == "does not build":
                accepted = True
            if result == "line gone" and expected == "line gone":
                accepted = True
            if not accepted:
                failures += 1
            line = f"{row['id']:>3} {row['unit']:<12} {result:<15} {row['file']}:{row['line']}"
            print(line + ("" if accepted else "  UNEXPECTED"))
            report.write(line + "\n")
    print(f"mutants: {len(rows)} run, {len(rows) - failures} accounted for, {failures} unexpected")
    return failures


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("file_list")
    draw_parser.add_argument("test")
    draw_parser.add_argument("--count", type=int, default=4)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--kind", choices=["both", "control", "data"], default="both")
    draw_parser.add_argument("--since", metavar="COMMIT",
                             help="draw only lines changed since COMMIT (git diff -U0 COMMIT)")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--unit", default="")
    run_parser.add_argument("--work", default="build/mutants")
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return 1 if run(args) else 0


if __name__ == "__main__":
    sys.exit(main())
