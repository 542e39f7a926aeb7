#!/usr/bin/env bash
# ============================================================================
# check_runs.sh : outcome of every run of a run list
# ============================================================================
#
# Usage: check_runs.sh LABEL RUNS
# A run passes only when its status file holds PASS. An empty or missing list
# and a missing status fail.

set -u
label=$1
runs=$2

[ -s "$runs" ] || { echo "$label: no runs listed in $runs"; exit 1; }

failed=0
while read -r log seed module args; do
  status=$(cat "${log%.log}.status" 2>/dev/null || echo "FAIL no status")
  shown=$(echo "$args" | sed 's/+case=[^ ]*//; s/^ *//')
  echo "$label $(basename "${log%.log}")${shown:+ $shown}: $status"
  if [ "$status" != PASS ]; then
    failed=1
    [ -f "$log" ] && tail -30 "$log"
  fi
done < "$runs"
exit $failed
