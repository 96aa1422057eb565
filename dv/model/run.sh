#!/usr/bin/env bash
# Check every Murphi model under dv/model with rumur
set -uo pipefail
cd "$(dirname "$0")/../.."
out=build/model
mkdir -p "$out"
status=0
shopt -s nullglob
models=(dv/model/*.m)
if [[ ${#models[@]} -eq 0 ]]; then
  echo "FAIL no model found"
  exit 1
fi
for model in "${models[@]}"; do
  name=$(basename "$model" .m)
  start=$SECONDS
  if rumur "$model" -o "$out/$name.c" >"$out/$name.log" 2>&1 &&
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >>"$out/$name.log" 2>&1 &&
    timeout 300 "$out/$name" >>"$out/$name.log" 2>&1 &&
    grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name ($(grep -E 'states? (explored|visited)|[0-9]+ states' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//; s/\.$//'), $((SECONDS - start)) s in all)"
  else
    echo "FAIL $name (see $out/$name.log)"
    status=1
  fi
done
exit $status
