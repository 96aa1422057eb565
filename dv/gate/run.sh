#!/usr/bin/env bash
# Gate-level run of abt_top at the layout sizes, starting from X in Icarus
set -euo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

repo=$PWD
work=$repo/build/gate
design=abt_top

[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "FLOW_HOME does not point at the flow"; exit 1; }
command -v iverilog > /dev/null || { echo "iverilog not found"; exit 1; }

# Netlist
# Synthesized from a copy of rtl/ with the same config and sizes as make pnr,
# unless NETLIST names one already made that way.
rm -rf "$work"
mkdir -p "$work/src"
if [[ -n ${NETLIST:-} ]]; then
  netlist=$NETLIST
else
  cp -a rtl "$work/src/"
  grep -v '^\s*\(#\|$\)' "$work/src/rtl/abt_top.f" > "$work/src/files.f"
  echo "synthesizing $design at the layout sizes in ${work#$repo/}"
  if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$work" \
       DESIGN_NAME="$design" SOURCE_DIR="$work/src" FILE_LIST="$work/src/files.f" LAYOUT_SIZES=1 \
       synth > "$work/synth.log" 2>&1; then
    tail -30 "$work/synth.log"
    echo "synthesis failed, see ${work#$repo/}/synth.log"
    exit 1
  fi
  netlist=$work/results/asap7/$design/base/1_2_yosys.v
fi
grep -q "^module $design\b" "$netlist" 2>/dev/null || { echo "no netlist of $design in $netlist"; exit 1; }

# Simulation
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
if ! iverilog -g2012 -o "$work/tb.vvp" -s abt_gate_tb "$repo/dv/gate/abt_gate_tb.sv" "$netlist" \
     "$cells"/*RVT*.v "$cells/empty.v" "$repo"/rtl/ram_models/*.sv > "$work/compile.log" 2>&1; then
  grep -v "sorry: ifnone" "$work/compile.log" | tail -20
  echo "Icarus could not compile the netlist, see ${work#$repo/}/compile.log"
  exit 1
fi
vvp -n "$work/tb.vvp" > "$work/sim.log" 2>&1 || true
grep -E "^(ERROR|PASS|FAIL|m_radio|m_eth|initialized)" "$work/sim.log" | head -40
grep -q "^PASS gate test" "$work/sim.log" || { echo "gate-level test failed, see ${work#$repo/}/sim.log"; exit 1; }
