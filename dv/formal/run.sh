#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal; any result other than PASS fails
set -uo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
out=build/formal
mkdir -p "$out"
status=0
shopt -s nullglob
proofs=(dv/formal/*/*.sby)
if [[ ${#proofs[@]} -eq 0 ]]; then
  echo "FAIL no proof found"
  exit 1
fi
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  dir=$(dirname "$sby_file")
  if (cd "$dir" && timeout 1800 sby -f -d "../../../$out/$name" "$(basename "$sby_file")") >"$out/$name.log" 2>&1 &&
    grep -q "DONE (PASS" "$out/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $out/$name.log)"
    status=1
  fi
done
exit $status
