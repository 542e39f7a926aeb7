#!/usr/bin/env python3
# ============================================================================
# perf_report.py : bandwidth runs beside the schedule model
# ============================================================================

import argparse
import multiprocessing
import os
import re
import statistics
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

TARGET    = 0.90
DRAWS_MIN = 16
JUDGED    = {"top_perf_gqa": "gqa", "top_perf_scattered": "scattered",
             "top_perf_shift_one": "shift_one", "top_perf_shift_eight": "shift_eight"}
CAUSES    = ("ar", "ids", "rob", "xlate", "norun", "other")

WINDOW_LINE = re.compile(r"^PERF key_phase_cycles=(\d+) beats=(\d+) ratio=")
BLOCK_LINE  = re.compile(r"^PERF block KEY_CYCLES_P0=(\d+) KEY_BEATS_P0=(\d+)")
PORT_LINE   = re.compile(r"^PERF port (\d+) key windows (\d+) cycles, (\d+) beats")
IDLE_LINE   = re.compile(r"^PERF idle port=(\d+) " + " ".join(f"{c}=(\\d+)" for c in CAUSES))
ORDER_LINE  = re.compile(r"^PERF read order (issue|random)")
DISCARD     = re.compile(r"covers (?:tail|deep)_lookaheads \d+ gate_holds \d+ discarded_beats (\d+)")
ERROR_LINE  = re.compile(r"^ERROR: (.*)")
TARGET_MISS = re.compile(r"PERF target \d+% missed")


class Missing(Exception):
    pass


# ============================================================================
# Runs
# ============================================================================

def read_runs(paths):
    """Runs of the lists that make perf writes: (row, seed, log), where a row
    is the case name with the plusargs of its line in the test list."""
    runs = []
    for path in paths:
        with open(path) as handle:
            for text in handle:
                words = text.split()
                if len(words) < 4 or not words[3].startswith("+case="):
                    continue
                name = os.path.basename(words[3][len("+case="):])
                runs.append((" ".join([name] + words[4:]), int(words[1]), words[0]))
    return runs


def expected_order(row):
    return "random" if "+inorder=0" in row.split()[1:] else "issue"


def parse(path):
    """Figures of one run. Raises Missing for a line the run must print."""
    if not os.path.exists(path):
        raise Missing("no log")
    with open(path) as handle:
        lines = [line.strip() for line in handle]

    windows = {}
    idle = {}
    order = None
    discarded = []
    errors = []
    finished = False
    for line in lines:
        if m := WINDOW_LINE.match(line):
            windows[0] = (int(m[1]), int(m[2]))
        elif m := PORT_LINE.match(line):
            windows[int(m[1])] = (int(m[2]), int(m[3]))
        elif m := IDLE_LINE.match(line):
            idle[int(m[1])] = dict(zip(CAUSES, map(int, m.groups()[1:])))
        elif m := ORDER_LINE.match(line):
            order = m[1]
        elif m := DISCARD.search(line):
            discarded.append(int(m[1]))
        elif m := ERROR_LINE.match(line):
            if not TARGET_MISS.search(m[1]) and "FAIL dv/tests" not in m[1]:
                errors.append(m[1])
        if line.startswith("PASS ") or (line.startswith("ERROR: ") and "FAIL dv/tests" in line):
            finished = True

    missing = []
    if not finished:
        raise Missing("the run did not reach its end")
    if not windows:
        raise Missing("no PERF key window line")
    if 0 in windows and not any(BLOCK_LINE.match(line) for line in lines) \
            and not any(PORT_LINE.match(line) for line in lines):
        missing.append("no PERF block line")
    for port in windows:
        if port not in idle:
            missing.append(f"no PERF idle line for port {port}")
    if not discarded:
        raise Missing("no discarded_beats count from the scheduler checker")

    cycles = sum(c for c, _ in windows.values())
    beats = sum(b for _, b in windows.values())
    drop = sum(discarded)
    causes = None
    if all(port in idle for port in windows):
        causes = {c: sum(idle[p][c] for p in windows) for c in CAUSES}
    return {"cycles": cycles, "beats": beats, "ratio": beats / cycles,
            "useful": (beats - drop) / cycles, "discarded": drop,
            "fraction": drop / beats if beats else 0.0, "idle": causes, "order": order,
            "errors": errors, "missing": missing}


# ============================================================================
# Model
# ============================================================================

def model_run(task):
    import sched_model as sm
    profile, seed, rules = task
    settings = {"depth_by_plane": sm.DEPTH_BY_PLANE} if rules == "depth" else sm.RULES[rules]
    report = sm.PortModel(sm.perf_job(profile, draw=seed), sm.Config(seed=seed, **settings)).run()
    total = report["beats"]
    return {"ratio": report["ratio"], "useful": report["ratio_useful"],
            "discarded": report["discarded"],
            "fraction": report["discarded"] / total if total else 0.0,
            "idle": report["idle"]}


def model_runs(pairs, rules, jobs):
    """The schedule model on the draw and memory seed of every judged run."""
    tasks = [(profile, seed, rules) for profile, seed in pairs]
    with multiprocessing.Pool(max(1, jobs)) as pool:
        return dict(zip(pairs, pool.map(model_run, tasks)))


# ============================================================================
# Table
# ============================================================================

def idle_text(idle):
    if idle is None:
        return "missing"
    return "/".join(str(round(idle[c])) for c in CAUSES)


def spread(rows, ratios, orders):
    """Minimum, median and maximum of every row over its draws, and the draws
    under the target where the row is judged."""
    print(f"{'row':38} {'order':6} {'draws':>5} {'min':>6} {'median':>6} {'max':>6} "
          f"{'< 90%':>5}  judged")
    for row in rows:
        values = ratios.get(row, [])
        seen = orders.get(row, set())
        order = seen.pop() if len(seen) == 1 else "mixed" if seen else "-"
        judged = row.split()[0] in JUDGED
        if not values:
            print(f"{row:38} {order:6} {0:5d}")
            continue
        below = str(sum(value < TARGET for value in values)) if judged else "-"
        print(f"{row:38} {order:6} {len(values):5d} {100 * min(values):5.1f}% "
              f"{100 * statistics.median(values):5.1f}% {100 * max(values):5.1f}% {below:>5}  "
              f"{'yes' if judged else 'no'}")


def main():
    parser = argparse.ArgumentParser(description="bandwidth runs beside the schedule model")
    parser.add_argument("runs", nargs="+", help="run lists of make perf")
    parser.add_argument("--jobs", type=int, default=1, help="model processes")
    parser.add_argument("--no-model", action="store_true")
    parser.add_argument("--model-rules", default="rtl",
                        help="depth for the lookahead depth table alone, or a rule of the model "
                             "(rtl, the default, for the rules that the RTL builds)")
    args = parser.parse_args()

    runs = read_runs(args.runs)
    if not runs:
        sys.exit("perf: no run listed")
    rows = list(dict.fromkeys(row for row, _, _ in runs))
    pairs = sorted({(JUDGED[row.split()[0]], seed) for row, seed, _ in runs
                    if row.split()[0] in JUDGED})
    model = {} if args.no_model else model_runs(pairs, args.model_rules, args.jobs)

    failures = []
    ratios = {}
    orders = {}
    print(f"{'row':38} {'seed':>4} {'cycles':>6} {'beats':>5} {'ratio':>6} {'useful':>6} "
          f"{'disc%':>5}  {'idle ar/ids/rob/xlate/norun/other':34} "
          f"{'model':>6} {'useful':>6} {'disc%':>5}  model idle")
    for row, seed, path in runs:
        name = row.split()[0]
        try:
            run = parse(path)
        except Missing as reason:
            print(f"{row:38} {seed:4d}  missing: {reason}")
            failures.append(f"{row} seed {seed}: {reason}")
            continue
        line = (f"{row:38} {seed:4d} {run['cycles']:6d} {run['beats']:5d} "
                f"{100 * run['ratio']:5.1f}% {100 * run['useful']:5.1f}% "
                f"{100 * run['fraction']:4.1f}%  {idle_text(run['idle']):34}")
        profile = JUDGED.get(name)
        if (profile, seed) in model:
            m = model[profile, seed]
            line += (f" {100 * m['ratio']:5.1f}% {100 * m['useful']:5.1f}% "
                     f"{100 * m['fraction']:4.1f}%  {idle_text(m['idle'])}")
        print(line)
        ratios.setdefault(row, []).append(run["ratio"])
        orders.setdefault(row, set()).add(run["order"] or "-")
        for problem in run["missing"] + run["errors"]:
            failures.append(f"{row} seed {seed}: {problem}")
        if profile is None:
            continue
        if run["order"] != expected_order(row):
            failures.append(f"{row} seed {seed}: read order {run['order'] or 'not printed'}, "
                            f"the row asks for {expected_order(row)}")
        if run["ratio"] < TARGET:
            failures.append(f"{row} seed {seed}: ratio {100 * run['ratio']:.1f}% under "
                            f"{100 * TARGET:.0f}%")

    for row in rows:
        count = len([seed for other, seed, _ in runs if other == row])
        if row.split()[0] in JUDGED and count < DRAWS_MIN:
            failures.append(f"{row}: {count} draws, at least {DRAWS_MIN} are judged")
    for name in JUDGED:
        if not any(row.split()[0] == name for row in rows):
            failures.append(f"{name}: no line in the run lists")

    print()
    print("disc% is discarded lookahead beats over the beats of the key window. The model")
    print("returns the bursts of different read IDs in random order.")
    print()
    spread(rows, ratios, orders)
    print()
    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        sys.exit(1)
    print(f"perf: every draw of the judged rows at {100 * TARGET:.0f}% or more")


if __name__ == "__main__":
    main()
