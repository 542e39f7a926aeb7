#!/usr/bin/env bash
# ============================================================================
# run_suite.sh : run make targets, judge them against known issues
# ============================================================================
#
# Usage: run_suite.sh LOG_DIR KNOWN_ISSUES TARGET...
# Targets run in parallel (SUITE_JOBS, default the number of processors).
# A target listed as ``name`` in the known-issues file may fail without
# failing the suite; every other failure fails it.

set -u
log_dir=$1
known=$2
shift 2
jobs=${SUITE_JOBS:-$(nproc)}
mkdir -p "$log_dir"

[ -f "$known" ] || { echo "missing known-issues list $known"; exit 1; }

run_one() {
  local target=$1
  if make --no-print-directory "$target" > "$log_dir/$target.log" 2>&1; then
    echo PASS > "$log_dir/$target.result"
  else
    echo FAIL > "$log_dir/$target.result"
  fi
}

running=0
for target in "$@"; do
  rm -f "$log_dir/$target.result"
  run_one "$target" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

failed=0
passed=0
expected=0
for target in "$@"; do
  result=$(cat "$log_dir/$target.result" 2>/dev/null || echo FAIL)
  if [ "$result" = FAIL ] && grep -q "\`\`$target\`\`" "$known"; then
    result=XFAIL
    expected=$((expected + 1))
  elif [ "$result" = FAIL ]; then
    failed=$((failed + 1))
  else
    passed=$((passed + 1))
  fi
  printf '%-6s %s\n' "$result" "$target"
  if [ "$result" = FAIL ]; then
    tail -20 "$log_dir/$target.log" | sed 's/^/       /'
  fi
done

echo "suite: $# targets, $expected known failures listed in $known"
echo "suite: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
