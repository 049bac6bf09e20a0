#!/usr/bin/env bash
# Synthesize one unit or the whole design on ASAP7 and time it at the slow corner
set -euo pipefail
unit=${1:-kd_adapter}
module=${unit%%.*}
from=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/synth/$unit
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$module"
  DESIGN_NICKNAME="$unit" KD_ROOT="$root" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}")
export TMPDIR=/tmp

if [ -z "$from" ]; then
  # SYNTHESIS
  rm -rf "$work"
  mkdir -p "$work"
  cd "$work"
  "${flow[@]}" synth > "$work/synth.log" 2>&1 || { tail -n 30 "$work/synth.log"; echo "synthesis of $unit failed"; exit 1; }
  netlist=$work/results/asap7/$unit/base/1_2_yosys.v
  top=$module
  report=$work/timing.rpt
else
  # INSTANCE OF A LARGER NETLIST
  # The hierarchical netlist keeps one module per instance, named after the unit and its instance path
  netlist=$root/build/synth/$from/results/asap7/$from/base/1_2_yosys.v
  [ -f "$netlist" ] || { echo "no netlist $netlist (run make synth UNIT=$from first)"; exit 1; }
  if [ "$unit" = "$from" ]; then
    top=$unit
  else
    top=$(grep -o "^module \\\\$unit\\\$$from\\.[^ (]*" "$netlist" | head -n 1 | sed 's/^module \\//')
  fi
  [ -n "$top" ] || { echo "no instance of $unit in $netlist"; exit 1; }
  mkdir -p "$work"
  cd "$work"
  report=$work/timing_in_$from.rpt
  echo "timing $top"
fi
[ -f "$netlist" ] || { echo "synthesis produced no netlist"; exit 1; }

# SLOW-CORNER TIMING
libs=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "no slow-corner libraries"; exit 1; }
KD_LIBS="$libs" KD_NETLIST=$netlist KD_TOP=$top KD_ROOT=$root \
  sta -no_splash -exit "$root/syn/sta.tcl" > "$report" 2>&1
grep -q "^worst slack max -\?[0-9]" "$report" || { echo "timing report incomplete"; exit 1; }
sed -n '/^worst paths/,$p' "$report"
