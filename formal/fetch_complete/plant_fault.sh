#!/bin/sh
# ============================================================================
# plant_fault.sh : fetch completeness run against a deliberate RTL fault
# ============================================================================

# Usage: plant_fault.sh FAULT OUTPUT_DIR
#
# The faults are deliberate test bugs. Each is applied to a copy of the RTL in
# OUTPUT_DIR, never to rtl/. The fault counts as caught only when its proof
# task does not pass and names a failed assertion, and its bounded task ends
# in FAIL with a trace.
#
#   twice   the output queue keeps its read pointer when it pops beat 1 of a
#           burst, so that beat is released a second time (small_windows,
#           small_bmc)
#   stream  value beats are loaded into the queue of the other stream
#           (large_windows, large_bmc)

set -e

fault=$1
out=$2
here=$(dirname "$0")
root=$here/../..

case "$fault" in
  twice)
    tasks="small_windows small_bmc"
    old="        if (pop) begin
          rd_ptr <="
    new="        if (pop && fifo_meta[rd_ptr].run_sector != 4'd1) begin
          rd_ptr <="
    ;;
  stream)
    tasks="large_windows large_bmc"
    old="assign push = load_valid && (load_stream == STREAM_W'(s));"
    new="assign push = load_valid && ((load_stream ^ STREAM_W'(load_meta.kind == CL_VALUE)) == STREAM_W'(s));"
    ;;
  *)
    echo "plant_fault: unknown fault $fault"
    exit 2
    ;;
esac

rm -rf "$out"
mkdir -p "$out/rtl"
cp "$root/rtl/fetch/bsk_rob.sv" "$out/rtl/bsk_rob.sv"

# Apply the fault, and refuse a copy that the edit did not change
OLD="$old" NEW="$new" perl -0pi -e '$n = s/\Q$ENV{OLD}\E/$ENV{NEW}/; die "fault not applied\n" unless $n == 1' \
  "$out/rtl/bsk_rob.sv"
if cmp -s "$root/rtl/fetch/bsk_rob.sv" "$out/rtl/bsk_rob.sv"; then
  echo "plant_fault: $fault left the copy unchanged"
  exit 2
fi

# Same proof file, reading the faulty copy
abs=$(cd "$root" && pwd)
sed -e "s#^rtl/fetch/bsk_rob.sv#$(cd "$out" && pwd)/rtl/bsk_rob.sv#" \
    -e "s#^rtl/#$abs/rtl/#" -e "s#^formal/#$abs/formal/#" \
    "$here/fetch_complete.sby" > "$out/fetch_complete.sby"

caught=1
for task in $tasks; do
  log=$out/$task.log
  status=0
  sby -f -d "$out/$task" "$out/fetch_complete.sby" "$task" > "$log" 2>&1 || status=$?
  grep -E "failed assertion|DONE" "$log" | tail -3
  case "$task" in
    *_bmc) grep -q "DONE (FAIL" "$log" || caught=0 ;;
    *)     ! grep -q "DONE (PASS" "$log" || caught=0 ;;
  esac
  grep -q "failed assertion" "$log" || caught=0
  echo "plant_fault $fault $task: sby status $status"
done

if [ "$caught" = 1 ]; then
  echo "plant_fault $fault: caught"
  exit 0
fi
echo "plant_fault $fault: not caught"
exit 1
