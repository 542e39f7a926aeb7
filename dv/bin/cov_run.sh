#!/usr/bin/env bash
# ============================================================================
# cov_run.sh : run one coverage binary and record its outcome
# ============================================================================
#
# Usage: cov_run.sh BINARY PREFIX SEED [PLUSARG...]
# Writes PREFIX.log, PREFIX.dat and PREFIX.status. The status holds PASS only
# when the run finished with exit code 0, wrote its coverage data and logged
# no error; anything else is FAIL with the reason.

set -u
[ $# -ge 3 ] || { echo "usage: cov_run.sh BINARY PREFIX SEED [PLUSARG...]"; exit 2; }
binary=$1
prefix=$2
seed=$3
shift 3

mkdir -p "$(dirname "$prefix")"
rm -f "$prefix.log" "$prefix.dat" "$prefix.status"

# Outcome
if [ ! -x "$binary" ]; then
  echo "FAIL not built: $binary" > "$prefix.status"
else
  "$binary" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$prefix.dat" "$@" > "$prefix.log" 2>&1
  code=$?
  if [ "$code" -ne 0 ]; then
    echo "FAIL exit code $code" > "$prefix.status"
  elif grep -q '%Error' "$prefix.log"; then
    echo "FAIL error in log" > "$prefix.status"
  elif [ ! -s "$prefix.dat" ]; then
    echo "FAIL no coverage data" > "$prefix.status"
  else
    echo "PASS" > "$prefix.status"
  fi
fi

# Report
status=$(cat "$prefix.status")
printf '%-40s %s\n' "$(basename "$(dirname "$prefix")")/$(basename "$prefix")" "$status"
if [ "$status" != PASS ] && [ -f "$prefix.log" ]; then
  grep -m 3 '%Error' "$prefix.log" | sed 's/^/    /'
fi
exit 0
