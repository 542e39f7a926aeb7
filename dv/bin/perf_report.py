#!/usr/bin/env python3
# ============================================================================
# perf_report.py : bandwidth runs beside the schedule model
# ============================================================================

import argparse
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

TARGET = 0.90
JUDGED = {"top_perf_gqa": "gqa", "top_perf_scattered": "scattered"}
CAUSES = ("ar", "ids", "rob", "xlate", "norun", "other")

WINDOW_LINE = re.compile(r"^PERF key_phase_cycles=(\d+) beats=(\d+) ratio=")
BLOCK_LINE  = re.compile(r"^PERF block KEY_CYCLES_P0=(\d+) KEY_BEATS_P0=(\d+)")
PORT_LINE   = re.compile(r"^PERF port (\d+) key windows (\d+) cycles, (\d+) beats")
IDLE_LINE   = re.compile(r"^PERF idle port=(\d+) " + " ".join(f"{c}=(\\d+)" for c in CAUSES))
DISCARD     = re.compile(r"covers (?:tail|deep)_lookaheads \d+ gate_holds \d+ discarded_beats (\d+)")
ERROR_LINE  = re.compile(r"^ERROR: (.*)")
TARGET_MISS = re.compile(r"PERF target \d+% missed")


class Missing(Exception):
    pass


# ============================================================================
# Runs
# ============================================================================

def perf_rows(tests):
    rows = []
    with open(tests) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#") or len(fields) < 3 or fields[2] != "perf":
                continue
            for seed in fields[1].split(","):
                rows.append((fields[0], int(seed)))
    return rows


def parse(path):
    """Figures of one run. Raises Missing for a line the run must print."""
    if not os.path.exists(path):
        raise Missing("no log")
    with open(path) as handle:
        lines = [line.strip() for line in handle]

    windows = {}
    idle = {}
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
            "fraction": drop / beats if beats else 0.0, "idle": causes, "errors": errors,
            "missing": missing}


# ============================================================================
# Model
# ============================================================================

def model_runs(profiles, seeds, rules):
    import sched_model as sm
    settings = {"depth_by_plane": sm.DEPTH_BY_PLANE} if rules == "depth" else sm.RULES[rules]
    figures = {}
    for profile in profiles:
        job = sm.perf_job(profile)
        for seed in seeds:
            report = sm.PortModel(job, sm.Config(seed=seed, **settings)).run()
            total = report["beats"]
            figures[profile, seed] = {
                "ratio": report["ratio"], "useful": report["ratio_useful"],
                "discarded": report["discarded"],
                "fraction": report["discarded"] / total if total else 0.0,
                "idle": report["idle"]}
    return figures


# ============================================================================
# Table
# ============================================================================

def idle_text(idle):
    if idle is None:
        return "missing"
    return "/".join(str(round(idle[c])) for c in CAUSES)


def main():
    parser = argparse.ArgumentParser(description="bandwidth runs beside the schedule model")
    parser.add_argument("--logs", default="build/top", help="folder of the top-level logs")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--no-model", action="store_true")
    parser.add_argument("--model-rules", default="rtl",
                        help="depth for the lookahead depth table alone, or a rule of the model "
                             "(rtl, the default, for the rules that the RTL builds)")
    args = parser.parse_args()

    rows = perf_rows(args.tests)
    judged = sorted({(JUDGED[name], seed) for name, seed in rows if name in JUDGED})
    model = {} if args.no_model else model_runs(sorted({p for p, _ in judged}),
                                                sorted({s for _, s in judged}),
                                                args.model_rules)

    failures = []
    print(f"{'case':24} {'seed':>4} {'cycles':>6} {'beats':>5} {'ratio':>6} {'useful':>6} "
          f"{'disc%':>5}  {'idle ar/ids/rob/xlate/norun/other':34} "
          f"{'model':>6} {'useful':>6} {'disc%':>5}  model idle")
    for name, seed in rows:
        path = os.path.join(args.logs, name, f"seed{seed}.log")
        try:
            run = parse(path)
        except Missing as reason:
            print(f"{name:24} {seed:4d}  missing: {reason}")
            failures.append(f"{name} seed {seed}: {reason}")
            continue
        line = (f"{name:24} {seed:4d} {run['cycles']:6d} {run['beats']:5d} "
                f"{100 * run['ratio']:5.1f}% {100 * run['useful']:5.1f}% "
                f"{100 * run['fraction']:4.1f}%  {idle_text(run['idle']):34}")
        profile = JUDGED.get(name)
        if (profile, seed) in model:
            m = model[profile, seed]
            line += (f" {100 * m['ratio']:5.1f}% {100 * m['useful']:5.1f}% "
                     f"{100 * m['fraction']:4.1f}%  {idle_text(m['idle'])}")
        print(line)
        for problem in run["missing"] + run["errors"]:
            failures.append(f"{name} seed {seed}: {problem}")
        if profile and run["ratio"] < TARGET:
            failures.append(f"{name} seed {seed}: ratio {100 * run['ratio']:.1f}% under "
                            f"{100 * TARGET:.0f}%")

    print()
    print("disc% is discarded lookahead beats over the beats of the key window")
    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        sys.exit(1)
    print("perf: every gqa and scattered run at 90% or more")


if __name__ == "__main__":
    main()
