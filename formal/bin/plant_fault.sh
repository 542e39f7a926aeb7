#!/bin/sh
# ============================================================================
# plant_fault.sh : proof tasks run against a deliberate RTL fault
# ============================================================================

# Usage: plant_fault.sh FAULT OUTPUT_DIR
#
# The faults are deliberate test bugs. Each is applied to a copy of one RTL
# file in OUTPUT_DIR, never to rtl/. The fault counts as caught only when
# every task named for it ends without a pass and names a failed assertion.

set -e

fault=$1
out=$2
here=$(dirname "$0")
root=$(cd "$here/../.." && pwd)
limit=${FAULT_LIMIT:-1200}

case "$fault" in
  twice)
    # The output queue keeps its read pointer when it pops beat 1 of a burst
    source=rtl/fetch/bsk_rob.sv
    proof=fetch_complete
    tasks="small_windows small_bmc"
    old="        if (pop) begin
          rd_ptr <="
    new="        if (pop && fifo_meta[rd_ptr].run_sector != 4'd1) begin
          rd_ptr <="
    ;;
  stream)
    # Value beats are loaded into the queue of the other stream
    source=rtl/fetch/bsk_rob.sv
    proof=fetch_complete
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
copy=$out/rtl/$(basename "$source")
cp "$root/$source" "$copy"

# Apply the fault, and refuse a copy that the edit did not change
OLD="$old" NEW="$new" perl -0pi -e '$n = s/\Q$ENV{OLD}\E/$ENV{NEW}/; die "fault not applied\n" unless $n == 1' "$copy"
if cmp -s "$root/$source" "$copy"; then
  echo "plant_fault: $fault left the copy unchanged"
  exit 2
fi

# Same proof file, reading the faulty copy
sed -e "s#^$source\$#$(cd "$out" && pwd)/rtl/$(basename "$source")#" \
    -e "s#^rtl/#$root/rtl/#" -e "s#^formal/#$root/formal/#" \
    -e "s/^timeout .*/timeout $limit/" -e "/^[a-z_~]*: *timeout /d" \
    "$root/formal/$proof/$proof.sby" > "$out/$proof.sby"
grep -q "^timeout " "$out/$proof.sby" || sed -i -e "s/^\[options\]/[options]\ntimeout $limit/" "$out/$proof.sby"

caught=1
for task in $tasks; do
  log=$out/$task.log
  status=0
  start=$(date +%s)
  timeout -k 30 $((limit + 120)) sby -f -d "$out/$task" "$out/$proof.sby" "$task" > "$log" 2>&1 || status=$?
  result=$(cat "$out/$task/status" 2>/dev/null | awk '{ print $1 }')
  grep -E "failed assertion|DONE" "$log" | tail -3
  if grep -q "failed assertion" "$log" && [ "$result" != PASS ]; then
    echo "plant_fault $fault $task: caught, ${result:-no status}, $(( $(date +%s) - start )) s"
  else
    echo "plant_fault $fault $task: not caught, ${result:-no status}, $(( $(date +%s) - start )) s"
    caught=0
  fi
done

if [ "$caught" = 1 ]; then
  echo "plant_fault $fault: caught"
  exit 0
fi
echo "plant_fault $fault: not caught"
exit 1
