#!/usr/bin/env python3
# ============================================================================
# sim_batch.py : many runs of one bench from shared builds
# ============================================================================
#
# Usage: sim_batch.py RUNS WORK JOBS TIMEOUT -- SIMULATOR_ARGS...
# Each line of RUNS is one run: LOG SEED MODULE [PLUSARG...], where MODULE is
# the design whose start state is drawn from SEED, or - for a four-state run.
# Every run leaves LOG and a status file beside it (LOG without .log, plus
# .status) that holds PASS or FAIL with the reason.

import os
import shutil
import subprocess
import sys


def read_runs(path):
    runs = []
    with open(path) as listing:
        for text in listing:
            words = text.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 3:
                sys.exit(f"{path}: run without log, seed and module: {text.strip()}")
            log, seed, module = words[:3]
            runs.append((log, seed, module, words[3:]))
    return runs


def lane(seed, module, plusargs):
    options = [f"--seed={seed}"]

    # A drawn start state is fixed when the bench is built, so the draw names
    # its seed. Rows that share a seed then share one build, and rows of
    # different seeds never do.
    if module != "-":
        options += [f"--two-state=random:{seed}", "--two-state-module", module]
    return " ".join(options + plusargs)


def status_path(log):
    return (log[:-len(".log")] if log.endswith(".log") else log) + ".status"


def main():
    if "--" not in sys.argv or sys.argv.index("--") != 5:
        sys.exit("usage: sim_batch.py RUNS WORK JOBS TIMEOUT -- SIMULATOR_ARGS...")
    runs_path, work, jobs, timeout = sys.argv[1:5]
    simulator_args = sys.argv[6:]
    runs = read_runs(runs_path)
    if not runs:
        sys.exit(f"{runs_path}: no run listed")

    # Fresh results
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for log, _, _, _ in runs:
        os.makedirs(os.path.dirname(log) or ".", exist_ok=True)
        for stale in (log, status_path(log)):
            if os.path.exists(stale):
                os.remove(stale)

    # Batch
    lanes = os.path.join(work, "lanes.txt")
    with open(lanes, "w") as handle:
        for _, seed, module, plusargs in runs:
            handle.write(lane(seed, module, plusargs) + "\n")
    out = os.path.join(work, "out")
    command = ["poppy", "batch", "--plain"] + simulator_args + \
              ["--lanes", lanes, "--out", out, "-j", jobs]
    if timeout != "0":
        command += ["--timeout", timeout]
    with open(os.path.join(work, "batch.log"), "w") as batch_log:
        subprocess.run(command, stdout=batch_log, stderr=subprocess.STDOUT)

    # Records
    records = {}
    records_path = os.path.join(out, "records.txt")
    if os.path.exists(records_path):
        with open(records_path) as handle:
            for text in handle:
                index, _, record = text.strip().partition(" ")
                records[index] = record

    # Logs and statuses
    failed = 0
    for index, (log, _, _, _) in enumerate(runs):
        row = os.path.join(out, "rows", str(index))
        with open(log, "w") as handle:
            for stream in ("stderr", "stdout"):
                path = os.path.join(row, stream)
                if os.path.exists(path):
                    with open(path, errors="replace") as part:
                        handle.write(part.read())
        record = records.get(str(index))
        if record is None:
            result = "FAIL no record of the run"
        elif record == "V EXIT status=0":
            result = "PASS"
        elif record.startswith("V EXIT status="):
            result = "FAIL exit code " + record.split("=", 1)[1]
        elif record == "V NONE timeout":
            result = f"FAIL no end within {timeout} s"
        else:
            result = f"FAIL {record}"
        if result != "PASS":
            failed += 1
        with open(status_path(log), "w") as handle:
            handle.write(result + "\n")

    with open(os.path.join(work, "batch.log")) as batch_log:
        tail = batch_log.read().strip().splitlines()[-1:]
    print(f"{runs_path}: {len(runs)} runs, {failed} failed; {' '.join(tail)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
