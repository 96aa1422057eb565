#!/usr/bin/env bash
# Full-size synthesis onto ASAP7 and timing at the slow corner before placement
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
repo=$PWD
work=$repo/build/synth
mkdir -p "$work"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$work")

"${flow[@]}" synth 2>&1 | tee "$work/synth.log" | tail -5

results=$work/results/asap7/abt_top/base
netlist=$results/1_synth.v
[[ -f $netlist ]] || netlist=$results/1_2_yosys.v
[[ -f $netlist ]] || { echo "no synthesized netlist"; exit 1; }

libs=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES = //p')
[[ -n $libs ]] || { echo "no slow-corner libraries"; exit 1; }

NETLIST=$netlist LIBS=$libs sta -no_init -no_splash -exit syn/sta.tcl 2>&1 | tee "$work/timing.rpt"
grep -q '^worst slack' "$work/timing.rpt" || { echo "timing report incomplete"; exit 1; }
