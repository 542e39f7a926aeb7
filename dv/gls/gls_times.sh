#!/bin/sh
# ============================================================================
# gls_times.sh : wall time and peak memory of one run
# ============================================================================

awk -F': ' '
  /Elapsed \(wall clock\)/ { wall = $2 }
  /Maximum resident set size/ { peak = $2 }
  END {
    if (wall == "" || peak == "") { print "gls: no time or memory in " FILENAME; exit 1 }
    printf "gls: %s wall, %.2f GiB peak\n", wall, peak / 1048576
  }' "$1"
