#!/usr/bin/env bash
# Gate-level checks of abt_top at the layout sizes
set -uo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

repo=$PWD
work=$repo/build/gate
design=abt_top
jobs=${GATE_JOBS:-4}

# Wall-clock limits in seconds
synth_limit=${SYNTH_LIMIT:-5400}
icarus_limit=${ICARUS_LIMIT:-1800}
build_limit=${BUILD_LIMIT:-3600}
run_limit=${RUN_LIMIT:-1800}

# Tools
missing=0
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "FLOW_HOME does not point at the flow"; missing=1; }
for tool in iverilog vvp verilator yosys timeout; do
  command -v $tool > /dev/null || { echo "$tool not found"; missing=1; }
done
[[ -x /usr/bin/time ]] || { echo "/usr/bin/time not found"; missing=1; }
(( missing )) && { echo "make gates: FAIL, tools missing"; exit 1; }
models=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$work"

# Results table, one row per step
rows=()
failed=0

record() {
  local name=$1 result=$2 detail=$3 seconds=$4
  rows+=("$(printf '%-32s %-5s %-50s %5d s' "$name" "$result" "$detail" "$seconds")")
  [[ $result == PASS ]] || failed=$((failed + 1))
  echo "$name: $result, $detail, $seconds s"
}

# Reads the PASS or FAIL line of a testbench log
verdict() {
  local log=$1 name=$2 title=$3 seconds=$4 code=$5
  local line
  line=$(grep -E "^(PASS|FAIL) $title" "$log" | tail -1)
  grep -E "^ERROR" "$log" | head -10
  if (( code == 124 )); then
    record "$name" FAIL "time-out" "$seconds"
  elif [[ -z $line ]]; then
    record "$name" FAIL "no result line, see ${log#$repo/}" "$seconds"
  elif [[ $line == PASS* && $code -eq 0 ]] && ! grep -qE "^(ERROR|%Error)" "$log"; then
    record "$name" PASS "${line#*: }" "$seconds"
  else
    record "$name" FAIL "${line#*: }" "$seconds"
  fi
}

# Both testbenches on the RTL
# A failure on the netlist that the RTL does not show is a gate-level
# finding, so the RTL runs come first and are part of the target.
for kind in reset traffic; do
  if [[ $kind == reset ]]; then
    bench=abt_gate_reset_tb
    title="gate reset test"
  else
    bench=abt_gate_tb
    title="gate test"
  fi
  name="$kind on the RTL (Verilator)"
  dir=$work/rtl-$kind
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$SECONDS
  if ! timeout "$build_limit" nice -n 10 verilator --binary --timing -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
       --x-assign unique --x-initial unique -DRTL --Mdir "$dir/obj" --top-module $bench -o $bench \
       -f rtl/abt_top_lint.f dv/gate/$bench.sv > "$dir/build.log" 2>&1; then
    grep -E "%Error" "$dir/build.log" | head -10
    record "$name" FAIL "no build, see ${dir#$repo/}/build.log" $((SECONDS - start))
    continue
  fi
  timeout "$run_limit" "$dir/obj/$bench" +verilator+rand+reset+2 +verilator+seed+1 > "$dir/sim.log" 2>&1
  verdict "$dir/sim.log" "$name" "$title" $((SECONDS - start)) $?
done

# Netlist
# A netlist is made with the config of make pnr and kept in build/gate/synth.
# It is synthesized again only when a source, the config or the SDC changed,
# and NETLIST=<file> uses one made elsewhere the same way.
synth=$work/synth
digest=$( (cat rtl/abt_top.f syn/config.mk syn/constraints.sdc
           grep -v '^\s*\(#\|$\)' rtl/abt_top.f | xargs cat) | sha256sum | cut -d' ' -f1)
if [[ -n ${NETLIST:-} ]]; then
  netlist=$(realpath -m "$NETLIST")
  echo "netlist: $netlist (given)"
elif [[ -f $synth/digest && $(cat "$synth/digest") == "$digest" && -f $synth/netlist.v ]]; then
  netlist=$synth/netlist.v
  echo "netlist: ${netlist#$repo/}, synthesized earlier from the same sources"
else
  rm -rf "$synth"
  mkdir -p "$synth/src"
  cp -a rtl "$synth/src/"
  grep -v '^\s*\(#\|$\)' "$synth/src/rtl/abt_top.f" > "$synth/src/files.f"
  echo "synthesizing $design at the layout sizes in ${synth#$repo/}"
  start=$SECONDS
  timeout "$synth_limit" nice -n 10 /usr/bin/time -v -o "$synth/time.log" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$synth" \
    DESIGN_NAME="$design" SOURCE_DIR="$synth/src" FILE_LIST="$synth/src/files.f" LAYOUT_SIZES=1 \
    synth > "$synth/synth.log" 2>&1
  code=$?
  seconds=$((SECONDS - start))
  result=$synth/results/asap7/$design/base/1_2_yosys.v
  if (( code != 0 )) || ! grep -q "^module $design\b" "$result" 2>/dev/null; then
    tail -20 "$synth/synth.log"
    record synthesis FAIL "$( ((code == 124)) && echo time-out || echo "see ${synth#$repo/}/synth.log")" $seconds
  else
    cp "$result" "$synth/netlist.v"
    echo "$digest" > "$synth/digest"
    memory=$(awk -F': ' '/Maximum resident/ {printf "%.1f GB", $2 / 1048576}' "$synth/time.log")
    stat=$synth/reports/asap7/$design/base/synth_stat.txt
    count=$(awk '$NF == "cells" {print $1; exit}' "$stat" 2> /dev/null)
    record synthesis PASS "${count:-unknown} cells, peak memory ${memory:-not measured}" $seconds
  fi
  netlist=$synth/netlist.v
fi

if ! grep -q "^module $design\b" "$netlist" 2>/dev/null; then
  record netlist FAIL "no module $design in ${netlist#$repo/}" 0
  echo "make gates: FAIL"
  exit 1
fi
instances=$(grep -cE '^\s+[A-Za-z0-9_]+ +[^ ]+ +\($' "$netlist")
macros=$(grep -cE '^\s+fakeram7_' "$netlist")
echo "netlist: $instances instances, $macros of them macros"

# Reset from X in Icarus
# The ASAP7 cell models start every flop at X, so this is the check that
# every control output is known once reset is asserted.
dir=$work/reset
rm -rf "$dir"
mkdir -p "$dir"
start=$SECONDS
timeout "$icarus_limit" nice -n 10 iverilog -g2012 -o "$dir/tb.vvp" -s abt_gate_reset_tb dv/gate/abt_gate_reset_tb.sv \
  "$netlist" "$models"/*RVT*.v "$models/empty.v" rtl/ram_models/*.sv > "$dir/compile.log" 2>&1
code=$?
if (( code != 0 )); then
  grep -v "sorry: ifnone" "$dir/compile.log" | tail -10
  record "reset from X (Icarus)" FAIL "$( ((code == 124)) && echo time-out || echo "no build, see ${dir#$repo/}/compile.log")" \
    $((SECONDS - start))
else
  compile_seconds=$((SECONDS - start))
  timeout "$icarus_limit" nice -n 10 vvp -n "$dir/tb.vvp" > "$dir/sim.log" 2>&1
  code=$?
  verdict "$dir/sim.log" "reset from X (Icarus)" "gate reset test" $((SECONDS - start)) $code
  echo "  (Icarus compile $compile_seconds s)"
fi

# Traffic both ways in Verilator
# Verilator cannot read the UDP tables of the cell models, so Yosys turns the
# cells into logic from the Liberty files and flattens the netlist. The
# macros stay black boxes and take our models from rtl/ram_models/.
dir=$work/traffic
rm -rf "$dir"
mkdir -p "$dir"
start=$SECONDS
libs=$(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" LAYOUT_SIZES=1 --no-print-directory \
       print-WC_LIB_FILES 2> /dev/null | sed -n 's/^WC_LIB_FILES: //p')
cell_libs=$(tr ' ' '\n' <<< "$libs" | grep -v '/fakeram' | grep .)
macro_libs=$(tr ' ' '\n' <<< "$libs" | grep '/fakeram' | grep .)
script=$dir/flatten.ys
{
  for lib in $cell_libs; do echo "read_liberty -ignore_miss_func $lib"; done
  for lib in $macro_libs; do echo "read_liberty -lib $lib"; done
  echo "read_verilog $netlist"
  echo "hierarchy -check -top $design"
  echo "flatten"
  echo "opt_clean -purge"
  echo "stat"
  echo "write_verilog -noattr $dir/flat.v"
} > "$script"
if [[ -z $cell_libs || -z $macro_libs ]]; then
  record "traffic both ways (Verilator)" FAIL "no cell libraries from the flow" 0
elif ! timeout "$build_limit" nice -n 10 yosys -q -l "$dir/flatten.log" -s "$script" > /dev/null 2>&1; then
  tail -10 "$dir/flatten.log"
  record "traffic both ways (Verilator)" FAIL "netlist not flattened, see ${dir#$repo/}/flatten.log" \
    $((SECONDS - start))
else
  flatten_seconds=$((SECONDS - start))

  # Verilator holds about 4 GB until it exits, so the C++ is compiled after
  # it and at -O0, which takes far less time and memory at this size.
  timeout "$build_limit" nice -n 10 verilator --cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --Mdir "$dir/obj" --top-module abt_gate_tb -o abt_gate_tb \
    dv/gate/abt_gate_tb.sv "$dir/flat.v" rtl/ram_models/*.sv > "$dir/build.log" 2>&1 &&
    timeout "$build_limit" nice -n 10 make -C "$dir/obj" -f Vabt_gate_tb.mk -j "$jobs" \
      OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 >> "$dir/build.log" 2>&1
  code=$?
  build_seconds=$((SECONDS - start - flatten_seconds))
  if (( code != 0 )); then
    grep -E "%Error|error:" "$dir/build.log" | head -10
    record "traffic both ways (Verilator)" FAIL "$( ((code == 124)) && echo time-out || echo "no build, see ${dir#$repo/}/build.log")" \
      $((SECONDS - start))
  else
    timeout "$run_limit" "$dir/obj/abt_gate_tb" +verilator+rand+reset+2 +verilator+seed+1 > "$dir/sim.log" 2>&1
    code=$?
    verdict "$dir/sim.log" "traffic both ways (Verilator)" "gate test" $((SECONDS - start)) $code
    echo "  (flatten $flatten_seconds s, Verilator build $build_seconds s)"
  fi
fi

# Summary
echo
echo "netlist ${netlist#$repo/}"
printf '%s\n' "${rows[@]}"
if (( failed == 0 )); then
  echo "make gates: PASS, ${#rows[@]} of ${#rows[@]} steps passed"
else
  echo "make gates: FAIL, $failed of ${#rows[@]} steps failed"
  exit 1
fi
