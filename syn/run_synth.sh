#!/usr/bin/env bash
# Synthesize one unit or the whole design on ASAP7 and time it at the slow corner
set -euo pipefail
unit=${1:-kd_adapter}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/synth/$unit
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit"
  KD_ROOT="$root" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}")
rm -rf "$work"
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp

# SYNTHESIS
"${flow[@]}" synth > "$work/synth.log" 2>&1 || { tail -n 30 "$work/synth.log"; echo "synthesis of $unit failed"; exit 1; }
netlist=$work/results/asap7/$unit/base/1_2_yosys.v
[ -f "$netlist" ] || { echo "synthesis produced no netlist"; exit 1; }

# SLOW-CORNER TIMING
libs=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "no slow-corner libraries"; exit 1; }
KD_LIBS="$libs" KD_NETLIST=$netlist KD_TOP=$unit KD_ROOT=$root \
  sta -no_splash -exit "$root/syn/sta.tcl" > "$work/timing.rpt" 2>&1
grep -q "^worst slack max -\?[0-9]" "$work/timing.rpt" || { echo "timing report incomplete"; exit 1; }
sed -n '/^worst paths/,$p' "$work/timing.rpt"
