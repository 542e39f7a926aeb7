#!/bin/sh
# ============================================================================
# run_set.sh : run one set of proof tasks, report CPU time
# ============================================================================

# Usage: run_set.sh SET JOBS KNOWN_ISSUES OUTPUT_DIR
#
# SET names a column of formal/tasks.txt (ci or long). JOBS tasks run at a
# time. The set fails when any of its tasks fails.

set -e

set=$1
jobs=$2
known=$3
out=$4
here=$(dirname "$0")

mkdir -p "$out"
list=$out/$set.tasks
# Tasks with the longest limits start first, so that no long proof is left
# to run alone at the end
awk -v set="$set" '!/^#/ && NF == 4 && $1 == set { print $2, $3, $4 }' "$here/../tasks.txt" |
  sort -s -k3,3nr > "$list"
[ -s "$list" ] || { echo "formal: no task in set $set"; exit 1; }

start=$(date +%s)
awk -v known="$known" -v out="$out" '{ print $1, $2, $3, known, out }' "$list" |
  xargs -P "$jobs" -L 1 sh -c '"$0" "$1" "$2" "$3" "$4" "$5" || true' "$here/run_task.sh"
wall=$(( $(date +%s) - start ))

# Every task must have left a result, and every result must pass
failed=0
cpu=0
while read -r proof task limit; do
  result=$out/${proof}_$task.result
  if [ ! -f "$result" ]; then
    echo "formal $proof:$task left no result"
    failed=$((failed + 1))
    continue
  fi
  cpu=$((cpu + $(sed -e 's/.*cpu \([0-9]*\) s.*/\1/' "$result")))
  case "$(cat "$result")" in
    *" PASS,"*|*"(known issue)"*) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "$list"

tasks=$(wc -l < "$list")
echo "formal $set: $tasks tasks, $failed failed, wall $wall s, cpu $cpu s ($((cpu / 60)) min)"
[ "$failed" = 0 ]
