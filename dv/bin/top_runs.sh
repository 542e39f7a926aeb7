#!/usr/bin/env bash
# ============================================================================
# top_runs.sh : run lists of top-level cases
# ============================================================================
#
# Usage: top_runs.sh [--draws] OUT_DIR MODULE CASE...
# Writes OUT_DIR/CASE/runs.txt for each case, one line per row and seed of
# dv/tests/tests.txt, and prints every line. With --draws the run of seed N
# takes the vectors of draw N (dv/tests/cases/drawN/CASE).

set -eu
draws=0
if [ "${1:-}" = --draws ]; then
  draws=1
  shift
fi
out=$1
module=$2
shift 2

for name in "$@"; do
  rm -rf "${out:?}/$name"
  mkdir -p "$out/$name"
done

# A row that repeats an earlier row's seed and plusargs is left out, because
# its run would be the same
awk -v out="$out" -v module="$module" -v names="$*" -v draws="$draws" '
  BEGIN { count = split(names, list, " "); for (i = 1; i <= count; i++) wanted[list[i]] = 1 }
  /^#/ || !NF || !($1 in wanted) { next }
  {
    row[$1]++
    args = ""
    for (i = 4; i <= NF; i++) args = args " " $i
    seeds = split($2, seed, ",")
    for (i = 1; i <= seeds; i++) {
      key = $1 " " seed[i] args
      if (key in seen) continue
      seen[key] = 1
      vectors = draws ? "draw" seed[i] "/" $1 : $1
      line = out "/" $1 "/row" row[$1] "-seed" seed[i] ".log " seed[i] " " module \
             " +case=dv/tests/cases/" vectors args
      print line > (out "/" $1 "/runs.txt")
      print line
    }
  }' dv/tests/tests.txt
