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
  stale)
    # Buffer entry 0 stays valid after it is read
    source=rtl/fetch/bsk_rob.sv
    proof=fetch_complete
    tasks="small_entry0"
    old="        entry_valid[read_addr] <= 1'b0;"
    new="        entry_valid[read_addr] <= (read_addr == '0) && entry_valid[read_addr];"
    ;;
  loader_stop)
    # The sum pipeline runs on after a stop, so its last row write can
    # raise valid for a stopped job
    source=rtl/lane/bsk_query_loader.sv
    proof=soundness
    tasks="loader loader_bmc"
    old="    if (!rst_n || job.start || job.stop) begin
      sum_row    <= '0;"
    new="    if (!rst_n || job.start) begin
      sum_row    <= '0;"
    ;;
  loader_error)
    # A read error of the row beat is not recorded
    source=rtl/lane/bsk_query_loader.sv
    proof=soundness
    tasks="loader loader_bmc"
    old="      read_error  <= read_error || query_rd.rsp_err;"
    new="      read_error  <= read_error;"
    ;;
  report)
    # The slot report leaves lane 0 out, so a slot whose only live pair is
    # in lane 0 is reported dead
    source=rtl/lane/bsk_lane_array.sv
    proof=soundness
    tasks="lanes_max lanes_max_bmc"
    old="      slot_live_7 <= (live_out_6 != '0);"
    new="      slot_live_7 <= (live_out_6[LANES-1:1] != '0);"
    ;;
  bank)
    # The final filter reads bank 0 for every slot
    source=rtl/sb/bsk_scoreboard.sv
    proof=soundness
    tasks="filter"
    old="      pipe_bank_q       <= retire_slot[0];"
    new="      pipe_bank_q       <= 1'b0;"
    ;;
  drain)
    # The drain also waits for the new epoch's count to reach zero
    source=rtl/xlate/bsk_xlate_inv.sv
    proof=invalidate
    tasks="drain drain_induction"
    old="assign run_drained = run_valid && (epoch_count[!epoch] == '0);"
    new="assign run_drained = run_valid && (epoch_count[!epoch] == '0) && (epoch_count[epoch] == '0);"
    ;;
  stale_fill)
    # A fill made stale by a flip still serves and installs its line
    source=rtl/xlate/bsk_bt_xlate.sv
    proof=invalidate
    tasks="induction bmc"
    old="assign ret_current = !oldest_stale && !inv_flip;"
    new="assign ret_current = !inv_flip;"
    ;;
  append_live)
    # A header is taken into the table with its slot not live
    source=rtl/append/bsk_kv_append.sv
    proof=append
    tasks="induction"
    old="        live[tail]          <= 1'b1;"
    new="        live[tail]          <= 1'b0;"
    ;;
  append_short)
    # A packet whose value writes are split counts one response too few, so
    # its slot stops being live before its last write is answered
    source=rtl/append/bsk_append_resp.sv
    proof=append
    tasks="induction"
    old="resp_split ? RESPONSE_W'(PLANES + 2)"
    new="resp_split ? RESPONSE_W'(PLANES + 1)"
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
