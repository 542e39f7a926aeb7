#!/bin/sh
# ============================================================================
# run_task.sh : one proof task under its time limit
# ============================================================================

# Usage: run_task.sh PROOF TASK LIMIT KNOWN_ISSUES OUTPUT_DIR
#
# Prints one line: the task, its outcome, wall and CPU seconds. The outcome is
# PASS, FAIL, ERROR or UNDECIDED (stopped at LIMIT seconds, or pdr gave up).
# An undecided task passes only when KNOWN_ISSUES names it as ``PROOF:TASK``.

proof=$1
task=$2
limit=$3
known=$4
out=$5
here=$(dirname "$0")

mkdir -p "$out"
dir=$out/${proof}_$task
log=$dir.log
times=$dir.time
rm -f "$dir.result"

# Limits
# sby stops its engines at the limit. The outer timeout is a backstop for a
# solver that ignores the signal, and is counted as undecided too.
sed -e "s/^timeout .*/timeout $limit/" -e "/^[a-z_~]*: *timeout /d" \
    "$here/../$proof/$proof.sby" > "$out/${proof}_$task.sby"
abs=$(cd "$here/../.." && pwd)
sed -i -e "s#^rtl/#$abs/rtl/#" -e "s#^formal/#$abs/formal/#" "$out/${proof}_$task.sby"
grep -q "^timeout " "$out/${proof}_$task.sby" ||
  sed -i -e "s/^\[options\]/[options]\ntimeout $limit/" "$out/${proof}_$task.sby"

start=$(date +%s)
status=0
/usr/bin/time -f "%U %S" -o "$times" \
  timeout -k 30 $((limit + 120)) sby -f -d "$dir" "$out/${proof}_$task.sby" "$task" \
  > "$log" 2>&1 || status=$?
wall=$(( $(date +%s) - start ))
cpu=$(awk 'END { printf "%d", $1 + $2 }' "$times" 2>/dev/null)

# Outcome
result=$(cat "$dir/status" 2>/dev/null | awk '{ print $1 }')
case "$result" in
  PASS)            outcome=PASS ;;
  FAIL)            outcome=FAIL ;;
  TIMEOUT|UNKNOWN) outcome=UNDECIDED ;;
  *)               if [ "$status" = 124 ] || [ "$status" = 137 ]; then outcome=UNDECIDED; else outcome=ERROR; fi ;;
esac

verdict=$outcome
if [ "$outcome" = UNDECIDED ] && grep -q "\`\`$proof:$task\`\`" "$known"; then
  verdict="UNDECIDED (known issue)"
fi
line="formal $proof:$task $verdict, wall $wall s, cpu ${cpu:-0} s"
echo "$line"
echo "$line" > "$dir.result"

case "$verdict" in
  PASS|"UNDECIDED (known issue)") exit 0 ;;
esac
grep -E "failed|Error|ERROR|summary" "$log" | tail -8
exit 1
