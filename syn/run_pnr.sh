#!/usr/bin/env bash
# Layout at the reduced sizes of syn/config.mk, of abt_top or of the unit or
# submodule named as argument, and its sign-off figures. With --check, only
# the reports of the last run are read. With --cover and a list of designs,
# only their coverage of rtl/abt_top.f is checked.
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

# Coverage of rtl/abt_top.f
# Every module in the file list must be laid out inside one of the designs.
# The glue of abt_top (reset synchronizer and init_done gate) and of abt_egate
# (four AND gates around its parts) is in no layout run.
if [[ ${1:-} == --cover ]]; then
  shift
  unlaid=" abt_top abt_reset_sync abt_egate "
  declare -A source_of
  for file in $(grep -v '^\s*\(#\|$\)' rtl/abt_top.f | grep -v '_pkg\.sv$'); do
    source_of[$(basename "$file" .sv)]=$file
  done

  contained=" $* "
  changed=1
  while (( changed )); do
    changed=0
    for module in "${!source_of[@]}"; do
      [[ $contained == *" $module "* ]] && continue
      for parent in $contained; do
        [[ -n ${source_of[$parent]:-} ]] || continue
        if grep -qE "^\s*$module\s*(#|[A-Za-z_][A-Za-z0-9_]*\s*\()" "${source_of[$parent]}"; then
          contained+="$module "
          changed=1
          break
        fi
      done
    done
  done

  missing=0
  for module in $(printf '%s\n' "${!source_of[@]}" | sort); do
    if [[ $contained != *" $module "* && $unlaid != *" $module "* ]]; then
      echo "no layout run contains $module"
      missing=1
    fi
  done
  exit $missing
fi

check_only=0
if [[ ${1:-} == --check ]]; then
  check_only=1
  shift
fi
design=${1:-abt_top}
shift || true
unit=$(cut -d_ -f1-2 <<< "$design")

repo=$PWD
if [[ $design == abt_top ]]; then
  work=$repo/build/pnr
else
  work=$repo/build/pnr-${design#abt_}
fi
start=$SECONDS

[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "FLOW_HOME does not point at the flow"; exit 1; }
[[ -f rtl/$design.sv ]] || { echo "no rtl/$design.sv"; exit 1; }

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/src/syn/config.mk" WORK_HOME="$work"
      DESIGN_NAME="$design" SOURCE_DIR="$work/src" FILE_LIST="$work/src/files.f"
      LAYOUT_SIZES=1 NUM_CORES="${NUM_CORES:-4}" "$@")

if (( ! check_only )); then
  # Source snapshot
  # The flow reads the config again at every step, so it is copied with the RTL.
  rm -rf "$work"
  mkdir -p "$work/src"
  cp -a rtl syn "$work/src/"
  grep -v '^\s*\(#\|$\)' "$work/src/rtl/abt_top.f" > "$work/src/top.f"
  if [[ $design == abt_top ]]; then
    cp "$work/src/top.f" "$work/src/files.f"
  else
    grep -E "_pkg\.sv$|^rtl/common/" "$work/src/top.f" > "$work/src/files.f"
    grep -E "^rtl/${unit}(_[a-z_]+)?\.sv$" "$work/src/top.f" | grep -v "_pkg\.sv$" >> "$work/src/files.f"
  fi

  echo "laying out $design in ${work#$repo/}"
  if ! "${flow[@]}" > "$work/flow.log" 2>&1; then
    tail -30 "$work/flow.log"
    echo "the flow failed, see ${work#$repo/}/flow.log"
    exit 1
  fi
  echo "flow took $(( (SECONDS - start) / 60 )) min"
fi

reports=$work/reports/asap7/$design/base
logs=$work/logs/asap7/$design/base

# Flow reports
finish=$reports/6_finish.rpt
[[ -f $finish ]] || { echo "no final report $finish"; exit 1; }
for section in "report_tns" "report_wns" "report_worst_slack" "setup_violation_count" \
               "hold_violation_count" "max_slew_violation_count" "max_cap_violation_count"; do
  grep -q "^finish $section\$" "$finish" || { echo "final report lacks $section"; exit 1; }
done
drc=$reports/5_route_drc.rpt
[[ -f $drc ]] || { echo "no router DRC report $drc"; exit 1; }
route_log=$logs/5_2_route.log
[[ -f $route_log ]] || { echo "no router log $route_log"; exit 1; }
finish_slew=$(sed -n 's/^max slew violation count \([0-9]*\)$/\1/p' "$finish" | tail -1)
finish_cap=$(sed -n 's/^max cap violation count \([0-9]*\)$/\1/p' "$finish" | tail -1)
[[ -n $finish_slew && -n $finish_cap ]] || { echo "final report lacks its slew or load violation count"; exit 1; }
drc_count=$(grep -c "^violation type" "$drc" || true)
router_count=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$route_log" | tail -1)
[[ -n $router_count ]] || { echo "router log has no violation count"; exit 1; }

# Corner timing, routed nets and size
figures=$work/figures.rpt
if ! "${flow[@]}" RUN_SCRIPT="$work/src/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=7_figures run > "$figures" 2>&1; then
  tail -20 "$figures"
  echo "the figures script failed, see ${figures#$repo/}"
  exit 1
fi
for key in "parasitics" "constraints" "timing WC setup" "timing WC hold" "timing BC setup" \
           "timing BC hold" "limits" "nets" "cells" "area"; do
  grep -qE "^$key " "$figures" || { echo "figures lack '$key', see ${figures#$repo/}"; exit 1; }
done

# Summary
grep -E "^(parasitics|constraints|timing|limits|nets|cells|area) " "$figures"
echo "router DRC violations $router_count, DRC report entries $drc_count"
echo "final report: max slew violations $finish_slew, max cap violations $finish_cap"
fail=0

# A figure that is not a plain number reads as -1, so it fails every check.
misses=$(awk '
  function value(field) {
    if (field !~ /^-?[0-9]+(\.[0-9]+)?$/) {
      print "cannot read: " $0
      return -1
    }
    return field + 0
  }
  $1 == "parasitics" && (value($3) != 0 || value($5) != 0) {print "drivers without extracted parasitics"}
  $1 == "constraints" && (value($3) != 0 || value($5) != 0) {print "unclocked or unconstrained endpoints or ports"}
  $1 == "timing" && (value($5) < 0 || value($7) < 0) {print "negative slack at a corner"}
  $1 == "limits" && (value($3) != 0 || value($5) != 0) {print "nets past the slew or load limit"}
  $1 == "nets" && (value($2) < 1 || value($4) != 0) {print "no signal nets or unrouted nets"}
  $1 == "cells" && (value($2) < 1 || value($4) < 0) {print "no standard cells"}
' "$figures")
if [[ -n $misses ]]; then
  echo "$misses"
  fail=1
fi
if (( finish_slew != 0 || finish_cap != 0 )); then
  echo "final report has slew or load violations"
  fail=1
fi
if (( router_count != 0 || drc_count != 0 )); then
  echo "router DRC violations left"
  fail=1
fi
if (( fail )); then
  echo "$design layout misses sign-off"
  exit 1
fi
echo "$design layout meets sign-off at both corners"
