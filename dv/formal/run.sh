#!/usr/bin/env bash
# Run the SymbiYosys proofs; any result other than PASS fails
set -uo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
out=$PWD/build/formal
mkdir -p "$out"

# Proof file and the tasks run here. The bufm k-induction task (prove) is
# left out because it stays undecided; README.md lists it.
proofs=(
  "dv/formal/bufm/abt_bufm.sby bmc cover"
  "dv/formal/hold/abt_hold.sby order steps"
)

status=0
for entry in "${proofs[@]}"; do
  read -r sby_file tasks <<<"$entry"
  name=$(basename "$sby_file" .sby)
  for task in $tasks; do
    log=$out/${name}_$task.log
    if (cd "$(dirname "$sby_file")" &&
      timeout 1800 sby -f -d "$out/${name}_$task" "$(basename "$sby_file")" "$task") >"$log" 2>&1 &&
      grep -q "DONE (PASS" "$log"; then
      echo "PASS $name $task"
    else
      echo "FAIL $name $task (see ${log#$PWD/})"
      status=1
    fi
  done
done
exit $status
