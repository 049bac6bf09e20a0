#!/usr/bin/env bash
# Synthesize one unit or the whole design on ASAP7 and time it at the slow corner
set -euo pipefail
unit=${1:-kd_adapter}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/synth/$unit
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" \
  KD_ROOT="$root" NUM_CORES="$(nproc)" WORK_HOME="$work" synth 2>&1 | tail -n 20
netlist=$work/results/asap7/$unit/base/1_2_yosys.v
[ -f "$netlist" ] || { echo "synthesis produced no netlist"; exit 1; }
libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" \
  KD_ROOT="$root" WORK_HOME="$work" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
KD_LIBS="$libs" KD_NETLIST=$netlist KD_TOP=$unit KD_ROOT=$root sta -no_splash -exit "$root/syn/sta.tcl" | tee "$work/timing.rpt"
grep -q "^worst slack max" "$work/timing.rpt" || { echo "timing report incomplete"; exit 1; }
