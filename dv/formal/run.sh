#!/usr/bin/env bash
# Run the SymbiYosys proofs; any result other than PASS fails
set -uo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
out=$PWD/build/formal
mkdir -p "$out"

# Proof file, task and wall-clock limit in seconds. The tasks run in
# parallel, at most FORMAL_JOBS at a time, and FORMAL_LIMIT overrides every
# limit on a loaded machine. "long" holds the tasks that take too long for
# CI.
set_name=${1:-ci}
case $set_name in
  ci)
    tasks=(
      "dv/formal/hold/abt_hold.sby order 480"
      "dv/formal/hold/abt_hold.sby steps 480"
      "dv/formal/hold/abt_hold.sby cover 480"
      "dv/formal/hold/abt_hold.sby release 480"
      "dv/formal/hold/abt_hold.sby first 480"
      "dv/formal/hold/abt_hold.sby second 480"
      "dv/formal/bufm/abt_bufm.sby bmc 480"
      "dv/formal/bufm/abt_bufm.sby cover 480"
    )
    ;;
  long)
    tasks=(
      "dv/formal/bufm/abt_bufm.sby bmc30 3600"
      "dv/formal/bufm/abt_bufm.sby pdr 2700"
      "dv/formal/hold/abt_hold.sby order_deep 3600"
      "dv/formal/hold/abt_hold.sby steps_deep 3600"
      "dv/formal/hold/abt_hold.sby turn 3600"
      "dv/formal/hold/abt_hold.sby sweep 3600"
      "dv/formal/hold/abt_hold.sby replay 3600"
    )
    ;;
  *)
    echo "usage: $0 [ci|long]"
    exit 2
    ;;
esac
jobs=${FORMAL_JOBS:-3}

# One task: sby in its own directory, then one summary line
run_task() {
  local sby_file=$1 task=$2 limit=$3
  local name dir log start rc result cpu
  limit=${FORMAL_LIMIT:-$limit}
  name=$(basename "$sby_file" .sby)
  dir=$out/${name}_$task
  log=$dir.log
  start=$SECONDS
  (cd "$(dirname "$sby_file")" &&
    timeout "$limit" sby -f -d "$dir" "$(basename "$sby_file")" "$task") >"$log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    result="FAIL (time-out after $limit s)"
  elif [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$log"; then
    result=PASS
  elif [ $rc -eq 0 ] && grep -q "DONE (FAIL, rc=0)" "$log"; then
    result="PASS (witness found)"
  elif grep -q "DONE (" "$log"; then
    result="FAIL ($(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-))"
  else
    result="FAIL (no result)"
  fi
  cpu=$(grep -o 'Elapsed process time.*(\([0-9]*\))' "$log" | tail -n 1 | grep -o '([0-9]*)' | tr -d '()')
  printf '%-22s %-28s %5d s wall %5s s CPU  %s\n' "$name $task" "$result" $((SECONDS - start)) \
    "${cpu:-?}" "${log#$PWD/}"
}

status=0
summary=$out/summary_$set_name.txt
: >"$summary"
running=0
for entry in "${tasks[@]}"; do
  read -r sby_file task limit <<<"$entry"
  run_task "$sby_file" "$task" "$limit" >>"$summary" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

cat "$summary"
passed=$(grep -c " PASS " "$summary")
echo "$passed passed, $((${#tasks[@]} - passed)) failed"
lines=$(wc -l <"$summary")
if [ "$lines" -ne ${#tasks[@]} ]; then
  echo "FAIL: $lines results for ${#tasks[@]} tasks"
  status=1
fi
if grep -qv " PASS " "$summary"; then
  status=1
fi
exit $status
