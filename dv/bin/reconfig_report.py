#!/usr/bin/env python3
# ============================================================================
# reconfig_report.py : drain times and calm comparisons of make reconfig
# ============================================================================

import glob
import os
import re
import sys

LIMIT = 1000
FIGURE = re.compile(r"^RECONFIG (\w+) (\d+) cycles")


def read(path):
    try:
        with open(path) as f:
            return f.read()
    except OSError:
        return None


def main():
    if len(sys.argv) < 3:
        print("usage: reconfig_report.py RUN_DIR CASE...")
        return 1
    root, cases = sys.argv[1], sys.argv[2:]
    failures = []
    worst = {}
    compared = 0

    for case in cases:
        runs = sorted(glob.glob(os.path.join(root, case, "seed*.busy.log")))
        if not runs:
            failures.append(f"{case}: no run")
        for busy_log in runs:
            stem = busy_log[:-len(".busy.log")]
            run = f"{case} {os.path.basename(stem)}"
            text = read(busy_log) or ""
            if "PASS " not in text:
                failures.append(f"{run}: did not pass")
            figures = 0
            for line in text.splitlines():
                match = FIGURE.match(line)
                if match:
                    figures += 1
                    kind, cycles = match.group(1), int(match.group(2))
                    if cycles > worst.get(kind, (-1, ""))[0]:
                        worst[kind] = (cycles, run)
            if figures == 0:
                failures.append(f"{run}: no drain figure")

            calm_log = stem + ".calm.log"
            if not os.path.exists(calm_log):
                continue
            if "PASS " not in (read(calm_log) or ""):
                failures.append(f"{run}: calm run did not pass")
            busy_dump = read(stem + ".busy.dump")
            calm_dump = read(stem + ".calm.dump")
            if not busy_dump or not calm_dump:
                failures.append(f"{run}: dump missing or empty")
            elif busy_dump != calm_dump:
                differ = sum(1 for a, b in zip(busy_dump.splitlines(), calm_dump.splitlines())
                             if a != b)
                failures.append(f"{run}: {differ} dumped ranges differ from the calm run")
            else:
                compared += 1

    print(f"{'Operation':<12} {'Worst cycles':>12}  Run")
    for kind in sorted(worst):
        cycles, run = worst[kind]
        verdict = "met" if cycles <= LIMIT else "missed"
        print(f"{kind:<12} {cycles:>12}  {run} ({verdict}, limit {LIMIT})")
        if cycles > LIMIT:
            failures.append(f"{kind}: {cycles} cycles in {run}, limit {LIMIT}")
    print(f"other queues bit-identical to the calm run in {compared} runs")
    for failure in failures:
        print(f"FAIL {failure}")
    print(f"reconfig: {len(cases)} cases, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
