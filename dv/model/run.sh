#!/usr/bin/env bash
# Check the Murphi model configurations of dv/model/models.list with rumur
set -uo pipefail
cd "$(dirname "$0")/../.."
out=build/model
mkdir -p "$out"
list=dv/model/models.list
limit=${MODEL_TIMEOUT:-300}
threads=${MODEL_THREADS:-0}

if [[ ! -f $list ]]; then
  echo "FAIL no $list"
  exit 1
fi

status=0
checked=0
while read -r name model state constants; do
  [[ -z $name || $name == \#* ]] && continue

  # Without names, as in make model, the long configurations are left out
  if [[ $# -eq 0 ]]; then
    [[ $state == run || $state == known ]] || continue
  else
    [[ " $* " == *" $name "* ]] || continue
  fi
  checked=$((checked + 1))
  start=$SECONDS
  log=$out/$name.log
  source_file=dv/model/$model.m
  if [[ ! -f $source_file ]]; then
    echo "FAIL $name (no $source_file)"
    status=1
    continue
  fi

  # Constants of the configuration replace those of the model
  cp "$source_file" "$out/$name.m"
  bad=0
  for pair in $constants; do
    constant=${pair%%=*}
    value=${pair#*=}
    if ! grep -qE "^  $constant: [0-9]+;" "$out/$name.m"; then
      echo "FAIL $name (no constant $constant in $source_file)"
      bad=1
    fi
    sed -i -E "s/^(  $constant: )[0-9]+;/\1$value;/" "$out/$name.m"
  done
  if [[ $bad -ne 0 ]]; then
    status=1
    continue
  fi

  if ! { rumur --threads "$threads" "$out/$name.m" -o "$out/$name.c" >"$log" 2>&1 &&
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >>"$log" 2>&1; }; then
    echo "FAIL $name (build, see $log)"
    status=1
    continue
  fi
  timeout "$limit" "$out/$name" >>"$log" 2>&1
  result=$?
  states=$(grep -E '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | sed 's/^[[:space:]]*//; s/\.$//')
  took=$((SECONDS - start))
  error=$(grep -iE 'assertion failed|invariant .* failed|deadlock|cover .* not hit|out-of-range' "$log" |
    head -1 | sed 's/^[[:space:]]*//')
  if [[ $result -eq 0 ]] && grep -q "No error found" "$log"; then
    if [[ $state == known ]]; then
      echo "PASS $name, listed as known ($states, $took s in all)"
    else
      echo "PASS $name ($states, $took s in all)"
    fi
  elif [[ $result -eq 124 ]]; then
    echo "FAIL $name (time-out after $limit s, see $log)"
    status=1
  elif [[ $state == known && -n $error ]] && grep -q "error(s) found" "$log"; then
    echo "KNOWN ISSUE $name: $error ($states, $took s in all, see $log)"
  else
    echo "FAIL $name: ${error:-no result} (see $log)"
    status=1
  fi
done <"$list"

if [[ $checked -eq 0 ]]; then
  echo "FAIL no configuration matched"
  exit 1
fi
exit $status
