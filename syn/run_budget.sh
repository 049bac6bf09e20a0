#!/usr/bin/env bash
# Port budgets of the instances $2 (space-separated paths) in the netlist of make synth UNIT=$1, at the slow corner
set -euo pipefail
from=$1
inst=$2
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$root/build/synth/$from/results/asap7/$from/base/1_2_yosys.v
[ -f "$netlist" ] || { echo "no netlist $netlist (run make synth UNIT=$from first)"; exit 1; }
[ -n "$inst" ] || { echo "no instance given (INST=<path>)"; exit 1; }
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$from" KD_ROOT="$root")
libs=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "no slow-corner libraries"; exit 1; }
export TMPDIR=/tmp
report=$root/build/synth/$from/budget.rpt
KD_LIBS="$libs" KD_NETLIST=$netlist KD_TOP=$from KD_INST=$inst KD_ROOT=$root \
  sta -no_splash -exit "$root/syn/budget.tcl" > "$report" 2>&1
grep -q "^budget " "$report" || { echo "budget report incomplete"; exit 1; }
grep "^instance \|^budget " "$report"
